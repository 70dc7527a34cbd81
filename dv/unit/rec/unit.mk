# =============================================================================
# unit.mk : eu_rec record cache unit tests
# =============================================================================

REC_FILES = -f rtl/pkg/files.f -f rtl/lib/files.f -f rtl/if/files.f -f rtl/rec/files.f \
            -f rtl/lib/checkers.f -f rtl/rec/checkers.f
REC_DEPS  = $(wildcard dv/unit/rec/*.sv dv/tb/eu_tb_if.sv rtl/rec/*.sv rtl/rec/*.f rtl/lib/*.sv rtl/if/*.sv \
            rtl/pkg/*.sv)
REC_SEED ?= 1

UNIT_TESTS += rec_unit rec_unit_small

.PHONY: test-rec_unit test-rec_unit_small

# -----------------------------------------------------------------------------
# Large build entries, then the small build's 512
# -----------------------------------------------------------------------------
$(BUILD)/test/rec_unit/Vtb_rec: $(REC_DEPS)
	mkdir -p $(BUILD)/test/rec_unit
	$(VERILATOR) $(VFLAGS) $(call unit_vflags,rec_unit) $(COV_VFLAGS) --top-module tb_rec -Mdir $(BUILD)/test/rec_unit \
	  -GENTRIES=2048 -GMSHRS=16 $(REC_FILES) dv/tb/eu_tb_if.sv dv/unit/rec/tb_rec.sv

$(BUILD)/test/rec_unit_small/Vtb_rec: $(REC_DEPS)
	mkdir -p $(BUILD)/test/rec_unit_small
	$(VERILATOR) $(VFLAGS) $(call unit_vflags,rec_unit_small) $(COV_VFLAGS) --top-module tb_rec -Mdir $(BUILD)/test/rec_unit_small \
	  -GENTRIES=512 -GMSHRS=16 $(REC_FILES) dv/tb/eu_tb_if.sv dv/unit/rec/tb_rec.sv

test-rec_unit: $(BUILD)/test/rec_unit/Vtb_rec
	$(BUILD)/test/rec_unit/Vtb_rec +SEED=$(REC_SEED) $(call cov_file,rec_unit)

test-rec_unit_small: $(BUILD)/test/rec_unit_small/Vtb_rec
	$(BUILD)/test/rec_unit_small/Vtb_rec +SEED=$(REC_SEED) $(call cov_file,rec_unit_small)

# -----------------------------------------------------------------------------
# Firmware commands through eu_regs_rec and eu_rec_arb, both sizes
# -----------------------------------------------------------------------------
REC_FW_FILES = -f rtl/pkg/files.f -f rtl/lib/files.f -f rtl/if/files.f -f rtl/rec/files.f \
               rtl/regs/eu_regs_pkg.sv rtl/regs/eu_regs_rec.sv \
               -f rtl/lib/checkers.f -f rtl/rec/checkers.f
REC_FW_DEPS  = $(REC_DEPS) rtl/regs/eu_regs_pkg.sv rtl/regs/eu_regs_rec.sv

UNIT_TESTS += rec_fw_unit rec_fw_unit_small

.PHONY: test-rec_fw_unit test-rec_fw_unit_small

$(BUILD)/test/rec_fw_unit/Vtb_rec_fw: $(REC_FW_DEPS)
	mkdir -p $(BUILD)/test/rec_fw_unit
	$(VERILATOR) $(VFLAGS) $(call unit_vflags,rec_fw_unit) $(COV_VFLAGS) --top-module tb_rec_fw \
	  -Mdir $(BUILD)/test/rec_fw_unit -GENTRIES=2048 -GMSHRS=16 $(REC_FW_FILES) dv/unit/rec/tb_rec_fw.sv

$(BUILD)/test/rec_fw_unit_small/Vtb_rec_fw: $(REC_FW_DEPS)
	mkdir -p $(BUILD)/test/rec_fw_unit_small
	$(VERILATOR) $(VFLAGS) $(call unit_vflags,rec_fw_unit_small) $(COV_VFLAGS) --top-module tb_rec_fw \
	  -Mdir $(BUILD)/test/rec_fw_unit_small -GENTRIES=512 -GMSHRS=16 $(REC_FW_FILES) dv/unit/rec/tb_rec_fw.sv

test-rec_fw_unit: $(BUILD)/test/rec_fw_unit/Vtb_rec_fw
	$(BUILD)/test/rec_fw_unit/Vtb_rec_fw $(call cov_file,rec_fw_unit)

test-rec_fw_unit_small: $(BUILD)/test/rec_fw_unit_small/Vtb_rec_fw
	$(BUILD)/test/rec_fw_unit_small/Vtb_rec_fw $(call cov_file,rec_fw_unit_small)
