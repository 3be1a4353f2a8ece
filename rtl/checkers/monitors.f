rtl/checkers/dmsc_directory_monitor.sv
rtl/checkers/dmsc_tracker_monitor.sv
