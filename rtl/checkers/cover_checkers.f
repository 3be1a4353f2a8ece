rtl/checkers/dmsc_directory_cover.sv
rtl/checkers/dmsc_tracker_cover.sv
rtl/checkers/dmsc_error_cover.sv
rtl/checkers/dmsc_top_cover.sv
rtl/checkers/dmsc_way_mask_cover.sv
rtl/checkers/dmsc_bandwidth_regulator_cover.sv
rtl/checkers/dmsc_slice_prefetch_cover.sv
