# =============================================================================
# m04.eqy : mutant m04 against the original eu_out_dec
# =============================================================================
# The fault takes the corrected count from finish[0]. Both designs are fed a
# well-formed result stream by m04_env.sv.

[gold]
read_slang --top eu_out_dec_equiv ${EU_SOURCE_TREE}/rtl/pkg/eu_pkg.sv ${EU_SOURCE_TREE}/rtl/if/eu_dec_res_if.sv ${EU_SOURCE_TREE}/rtl/lib/eu_crc16_step.sv ${EU_SOURCE_TREE}/rtl/lib/eu_crc16_adv.sv ${EU_SOURCE_TREE}/rtl/lib/eu_crc16_data.sv ${EU_SOURCE_TREE}/rtl/lib/eu_crc16_cw.sv ${EU_SOURCE_TREE}/rtl/out/eu_out_crc.sv ${EU_SOURCE_TREE}/rtl/out/eu_out_dec.sv ${EU_SOURCE_TREE}/dv/mutants/eqy/m04_env.sv
prep -top eu_out_dec_equiv
flatten
splitnets -format _ w:u_dut.cur w:u_dut.finish w:u_dut.hdr
opt_clean

[gate]
read_slang --top eu_out_dec_equiv ${EU_SOURCE_TREE}/rtl/pkg/eu_pkg.sv ${EU_SOURCE_TREE}/rtl/if/eu_dec_res_if.sv ${EU_SOURCE_TREE}/rtl/lib/eu_crc16_step.sv ${EU_SOURCE_TREE}/rtl/lib/eu_crc16_adv.sv ${EU_SOURCE_TREE}/rtl/lib/eu_crc16_data.sv ${EU_SOURCE_TREE}/rtl/lib/eu_crc16_cw.sv ${EU_SOURCE_TREE}/rtl/out/eu_out_crc.sv ${EU_MUTANT_TREE}/rtl/out/eu_out_dec.sv ${EU_SOURCE_TREE}/dv/mutants/eqy/m04_env.sv
prep -top eu_out_dec_equiv
flatten
splitnets -format _ w:u_dut.cur w:u_dut.finish w:u_dut.hdr
opt_clean

[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match dec_valid
gold-match dec_job
gold-match dec_ok
gold-match dec_path
gold-match dec_iterations
gold-match dec_corrected
gold-match dec_data
gold-match dec_last
gold-match note_room
gold-match ctx_tag
gold-match ctx_retries
gold-match ctx_dest
gold-match claim_won
gold-match host_free_valid
gold-match host_free_section
gold-match member_free_valid
gold-match member_free_section
gold-match seen_*
# Registers that the fault cannot reach are matched, and only registers,
# because a matched net is cut for every reader. The sequential part of the
# proof keeps the stream state, the header ok and corrected fields, and the
# check and corrected bits of the current and finishing results (corrected
# at bits 36:21 and check at bit 55 of a result record).
gold-match u_dut.cur_fresh
gold-match u_dut.free_mask
gold-match u_dut.note_reserved
gold-match u_dut.sections_free
gold-match u_dut.wr_beat
gold-match u_dut.u_crc.check_pass
gold-match u_dut.u_crc.check_valid
gold-match u_dut.u_crc.stage_field_a
gold-match u_dut.u_crc.stage_field_b
gold-match u_dut.u_crc.stage_last
gold-match u_dut.u_crc.u_cw.half_a
gold-match u_dut.u_crc.u_cw.running
gold-match u_dut.u_crc.u_cw.stage_beat
gold-match u_dut.u_crc.u_cw.stage_beat_contrib
gold-match u_dut.u_crc.u_cw.stage_meta_a
gold-match u_dut.u_crc.u_cw.stage_meta_b
gold-match u_dut.u_crc.u_cw.stage_valid
gold-match /u_dut\.cur_([0-9]|1[0-9]|20|3[7-9]|4[0-9]|5[0-4])/
gold-match /u_dut\.finish_([0-9]|1[0-9]|20|3[7-9]|4[0-9]|5[0-4]|5[6-9]|6[0-9]|7[0-6]|9[3-9]|10[0-9]|110)/
gold-match /u_dut\.hdr_(1[6-9]|2[0-35-9]|3[0-2])/

# One partition holds every output, so that no output is cut at another
[collect *]
group seen_*

[strategy pdr]
use sby
engine abc pdr
