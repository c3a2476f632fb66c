# reset value of dec_add_lane_q in kc_upd_em_plan, proved for kc_upd_em in two parts.
# plan: a miter of the two copies of kc_upd_em_plan (kc_upd_em_plan_miter.sv) proves by induction from reset that
#   every output but add_lane and every register but dec_add_lane_q agree in every cycle, add_bucket included, and
#   that add_lane and dec_add_lane_q agree once a decision (EM_DECIDE) or the end of a chain has loaded the plan.
#   the flops without reset (cmp_hit_q, cmp_free_q, cmp_err_q) start equal in both copies.
# loaded: on kc_upd_em (kc_upd_em_loaded_check.sv), the same watch on the plan's inputs proves that whenever the
#   sequencer is in EM_PLAN, and so whenever apply_start reads add_lane, a decision or the end of a chain has come
#   since reset.
# readers: add_lane has one reader, clr_loc_q in kc_upd_em.sv, loaded only at apply_start (EM_PLAN and
#   ctrl_em_apply) and only when the plan does not go to the stash. plan_em_plan does not go to kc_upd_em_seq or
#   kc_upd_em_lanes, and the checkers bound to kc_upd_em do not read it.
# so: the two copies of kc_upd_em read the same add_lane, and every output of kc_upd_em agrees in every cycle.
! sed 's/^module kc_upd_em_plan$/module kc_upd_em_plan_gold/' gold_rtl/upd/kc_upd_em_plan.sv > kc_upd_em_plan_gold.sv
read_slang --top kc_upd_em_plan_miter rtl/common/kc_pkg.sv rtl/upd/kc_upd_em_pkg.sv kc_upd_em_plan_gold.sv rtl/upd/kc_upd_em_plan.sv dv/mutants/equiv/kc_upd_em_plan_miter.sv
prep -top kc_upd_em_plan_miter
flatten
memory_map
opt_clean
async2sync
sat -tempinduct -prove-asserts -set-at 1 rst_n 0 -set-at 1 gold.cmp_hit_q gate.cmp_hit_q -set-at 1 gold.cmp_free_q gate.cmp_free_q -set-at 1 gold.cmp_err_q gate.cmp_err_q -maxsteps 8 -verify
design -reset

read_slang --top kc_upd_em_loaded_check rtl/common/kc_pkg.sv rtl/common/kc_sram_1r1w.sv rtl/upd/kc_upd_em_pkg.sv rtl/em/kc_em_crc.sv rtl/upd/kc_upd_cuckoo.sv rtl/upd/kc_upd_em_seq.sv rtl/upd/kc_upd_em_plan.sv rtl/upd/kc_upd_em_lanes.sv rtl/upd/kc_upd_em.sv dv/mutants/equiv/kc_upd_em_loaded_check.sv
prep -top kc_upd_em_loaded_check
flatten
memory_map
opt_clean
async2sync
sat -tempinduct -prove-asserts -set-at 1 rst_n 0 -maxsteps 8 -verify
