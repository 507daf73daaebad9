# Ring link model self-test

UNIT_TESTS += test-tb-link

TB_LINK_BUILD := $(BUILD)/tb_link
TB_LINK_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style

.PHONY: test-tb-link

# Send packets through the link model's one-shot faults and compare with the ring model
test-tb-link:
	@mkdir -p $(TB_LINK_BUILD)
	$(VERILATOR) $(TB_LINK_VFLAGS) -Idv/model rtl/pkg/ebc_pkg.sv dv/model/ebc_ref_pkg.sv \
	  dv/tb/ebc_tb_link.sv dv/unit/tblink/tb_link.sv --top-module tb_link -Mdir $(TB_LINK_BUILD) \
	  -o tb_link
	@$(TB_LINK_BUILD)/tb_link +verilator+seed+5 > $(TB_LINK_BUILD)/tb_link.log 2>&1; \
	  sim=$$?; cat $(TB_LINK_BUILD)/tb_link.log; \
	  test $$sim -eq 0 && grep -q '^TEST tb_link PASS' $(TB_LINK_BUILD)/tb_link.log
