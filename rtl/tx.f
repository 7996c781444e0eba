rtl/tx/czf_tx_pkg.sv
rtl/tx/czf_tx_short_plan.sv
rtl/tx/czf_tx_framer.sv
rtl/tx/czf_encoder.sv
rtl/tx/czf_tx_short_encoder.sv
rtl/tx/czf_tx_gearbox.sv
rtl/tx/czf_tx.sv
