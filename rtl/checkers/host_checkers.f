rtl/checkers/dmsc_ingress_credit_checker.sv
rtl/checkers/dmsc_egress_credit_checker.sv
rtl/checkers/dmsc_request_window_checker.sv
rtl/checkers/dmsc_host_port_checker.sv
rtl/checkers/dmsc_request_router_checker.sv
rtl/checkers/dmsc_channel_xbar_checker.sv
rtl/checkers/dmsc_routed_xbar_checker.sv
rtl/checkers/dmsc_prefetcher_checker.sv
