rtl/checkers/dmsc_tracker_checker.sv
rtl/checkers/dmsc_tracker_entry_checker.sv
rtl/checkers/dmsc_tracker_order_checker.sv
rtl/checkers/dmsc_tag_issue_checker.sv
rtl/checkers/dmsc_tag_arrays_checker.sv
rtl/checkers/dmsc_tag_pipe_checker.sv
rtl/checkers/dmsc_tag_prefetch_checker.sv
rtl/checkers/dmsc_tag_data_checker.sv
rtl/checkers/dmsc_directory_checker.sv
rtl/checkers/dmsc_tag_decide_maint_checker.sv
rtl/checkers/dmsc_line_buffer_checker.sv
rtl/checkers/dmsc_send_checker.sv
rtl/checkers/dmsc_way_mask_checker.sv
