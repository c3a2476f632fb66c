# reset value of hit_wr_scan in kc_hitmem, proved for kc_hitmem and its reader kc_upd_scan in two parts.
# hitmem: a miter of the two copies of kc_hitmem (kc_hitmem_miter.sv) proves by induction from reset that every
#   output and register agrees in every cycle, the bit array's inputs too, and that hit_wr_scan and the scan read
#   valid it drives agree from the second cycle after reset on. the bit array (kc_sram_1r1w, 8192 rows) is cut
#   out of both copies and its read data is left free but equal in both. that is sound: its read data is a
#   register of its inputs in earlier cycles and of its content, the content starts the same in both copies, and
#   the miter proves the inputs equal in every cycle. the other flops without reset start equal in both copies.
# scan: two copies of kc_upd_scan (kc_upd_scan_rvalid_miter.sv) whose read valids may differ in reset and in the
#   first cycle after it, and agree afterwards, agree in every output and register in every cycle.
# readers: in kc_alpm, hitmem_scan_rvalid goes only to kc_upd_scan, and both take rst_sync_n. the checkers
#   kc_upd_scan_chk and kc_hitmem_chk read it too; in that window their assertions are off (chk_live is low) and
#   their state does not change.
# so: the design with the fault behaves as the design without it in every cycle.
! sed 's/^module kc_hitmem$/module kc_hitmem_gold/' gold_rtl/em/kc_hitmem.sv > kc_hitmem_gold.sv
read_slang --top kc_hitmem_miter --blackboxed-module kc_sram_1r1w rtl/common/kc_pkg.sv rtl/common/kc_sram_1r1w.sv kc_hitmem_gold.sv rtl/em/kc_hitmem.sv dv/mutants/equiv/kc_hitmem_miter.sv
select -assert-count 2 kc_hitmem_miter/t:kc_sram_1r1w
delete kc_hitmem_miter/t:kc_sram_1r1w
setundef -undriven -anyseq kc_hitmem_miter/w:gold.sram_rdata kc_hitmem_miter/w:gate.sram_rdata
prep -top kc_hitmem_miter
flatten
memory_map
opt_clean
async2sync
sat -tempinduct -prove-asserts -set-assumes -set-at 1 rst_n 0 -set-at 1 gold.move_q gate.move_q -set-at 1 gold.hit_mod_q gate.hit_mod_q -set-at 1 gold.hit_carry_q gate.hit_carry_q -set-at 1 gold.hit_wr_addr gate.hit_wr_addr -set-at 1 gold.hit_wr_data gate.hit_wr_data -maxsteps 8 -verify
design -reset

read_slang --top kc_upd_scan_rvalid_miter rtl/common/kc_pkg.sv rtl/upd/kc_upd_scan.sv dv/mutants/equiv/kc_upd_scan_rvalid_miter.sv
prep -top kc_upd_scan_rvalid_miter
flatten
async2sync
sat -tempinduct -prove-asserts -set-assumes -set-at 1 rst_n 0 -maxsteps 8 -verify
