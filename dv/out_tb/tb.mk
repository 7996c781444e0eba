# Output unit testbench

OUT_TB_DIR := dv/out_tb
OUT_TB_OUT = $(BUILD)/out
OUT_TB_RTL := rtl/czf_pkg.sv rtl/common/czf_fifo.sv -f rtl/out.f $(OUT_TB_DIR)/czf_output_harness.sv
OUT_TB_SOURCES = $(OUT_TB_DIR)/out_tb.cc $(MODEL_SRCS)

# Simulation twin of the output proofs
OUT_TB_PROPS := dv/formal/czf_output_props.sv

.PHONY: test-out
test-out:
	@mkdir -p $(OUT_TB_OUT)
	$(VERILATOR_TB) --top-module czf_output_harness -Mdir $(OUT_TB_OUT) -o Vout_tb \
		-CFLAGS "-I$(abspath dv/model)" \
		$(OUT_TB_RTL) $(OUT_TB_PROPS) $(call cover_args,out) $(abspath $(OUT_TB_SOURCES)) > $(OUT_TB_OUT)/build.log 2>&1 \
		|| (tail -n 40 $(OUT_TB_OUT)/build.log; exit 1)
	$(OUT_TB_OUT)/Vout_tb +verilator+rand+reset+2
