rtl/rx/czf_rx_funnel.sv
rtl/rx/czf_hunt.sv
rtl/rx/czf_rx_check.sv
rtl/rx/czf_rx_align.sv
rtl/rx/czf_rx_framer.sv
rtl/rx/czf_dispatch.sv
