module kc_upd_em_plan_miter
  import kc_pkg::*;
  import kc_upd_em_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_upd_em_state_e                                     seq_all_state,
    input kc_upd_em_cmd_t                                       em_all_cmd,
    input logic                                                 em_plan_delete,
    input logic             [UPD_LOG_SPACE_W-1:0]               em_plan_log_space,
    input kc_upd_em_stash_t                                     em_plan_stash,
    input kc_em_row_t       [      UPD_LANES-1:0]               lanes_all_buf,
    input logic             [      UPD_LANES-1:0][EM_SLOTS-1:0] lanes_all_err,
    input logic             [      UPD_LANES-1:0]               lanes_all_got,
    input logic                                                 seq_all_mover_wide,
    input logic                                                 seq_plan_chain_enable,
    input logic                                                 seq_all_chain_end,
    input logic                                                 seq_plan_chain_placed,
    input logic             [  EM_SLOT_IDX_W-1:0]               seq_plan_home_slot
);

  kc_em_row_t                     buf_u      [UPD_LANES];
  logic            [EM_SLOTS-1:0] err_u      [UPD_LANES];

  kc_upd_em_plan_t                gold_plan;
  kc_upd_em_plan_t                gate_plan;
  kc_upd_em_rows_t                gold_rows;
  kc_upd_em_rows_t                gate_rows;
  kc_upd_em_fit_t                 gold_fit;
  kc_upd_em_fit_t                 gate_fit;
  logic                           gold_chain;
  logic                           gate_chain;
  logic                           loaded;

  always_comb begin
    for (int l = 0; l < UPD_LANES; l++) begin
      buf_u[l] = lanes_all_buf[l];
      err_u[l] = lanes_all_err[l];
    end
  end

  kc_upd_em_plan_gold gold (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_all_state        (seq_all_state),
      .em_all_cmd           (em_all_cmd),
      .em_plan_delete       (em_plan_delete),
      .em_plan_log_space    (em_plan_log_space),
      .em_plan_stash        (em_plan_stash),
      .lanes_all_buf        (buf_u),
      .lanes_all_err        (err_u),
      .lanes_all_got        (lanes_all_got),
      .seq_all_mover_wide   (seq_all_mover_wide),
      .seq_plan_chain_enable(seq_plan_chain_enable),
      .seq_all_chain_end    (seq_all_chain_end),
      .seq_plan_chain_placed(seq_plan_chain_placed),
      .seq_plan_home_slot   (seq_plan_home_slot),
      .plan_em_plan         (gold_plan),
      .plan_lanes_rows      (gold_rows),
      .plan_seq_fit         (gold_fit),
      .plan_seq_chain       (gold_chain)
  );

  kc_upd_em_plan gate (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_all_state        (seq_all_state),
      .em_all_cmd           (em_all_cmd),
      .em_plan_delete       (em_plan_delete),
      .em_plan_log_space    (em_plan_log_space),
      .em_plan_stash        (em_plan_stash),
      .lanes_all_buf        (buf_u),
      .lanes_all_err        (err_u),
      .lanes_all_got        (lanes_all_got),
      .seq_all_mover_wide   (seq_all_mover_wide),
      .seq_plan_chain_enable(seq_plan_chain_enable),
      .seq_all_chain_end    (seq_all_chain_end),
      .seq_plan_chain_placed(seq_plan_chain_placed),
      .seq_plan_home_slot   (seq_plan_home_slot),
      .plan_em_plan         (gate_plan),
      .plan_lanes_rows      (gate_rows),
      .plan_seq_fit         (gate_fit),
      .plan_seq_chain       (gate_chain)
  );

  // a decision (EM_DECIDE) or the end of a chain has loaded the plan since reset. kc_upd_em_loaded_check.sv
  // watches the same two inputs of the plan in kc_upd_em.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (seq_all_chain_end || (seq_all_state == EM_DECIDE)) begin
      loaded <= 1'b1;
    end
  end

  // every output but add_lane and every register but dec_add_lane_q agrees in every cycle; add_lane and
  // dec_add_lane_q agree once the plan is loaded. Until then no add mask is set, so add_bucket, which indexes the
  // add masks by the lane, agrees too.
  always_comb begin
    assert (gold_plan.code == gate_plan.code);
    assert (gold_plan.change == gate_plan.change);
    assert (gold_plan.stash_del == gate_plan.stash_del);
    assert (gold_plan.stash_put == gate_plan.stash_put);
    assert (gold_plan.stash_add == gate_plan.stash_add);
    assert (gold_plan.count_inc == gate_plan.count_inc);
    assert (gold_plan.count_dec == gate_plan.count_dec);
    assert (gold_plan.add_slot == gate_plan.add_slot);
    assert (gold_plan.add_bucket == gate_plan.add_bucket);
    assert (gold_plan.log_only == gate_plan.log_only);
    assert (gold_rows == gate_rows);
    assert (gold_fit == gate_fit);
    assert (gold_chain == gate_chain);
    assert (gold.cmp_hit_q == gate.cmp_hit_q);
    assert (gold.cmp_free_q == gate.cmp_free_q);
    assert (gold.cmp_err_q == gate.cmp_err_q);
    assert (gold.dec_code_q == gate.dec_code_q);
    assert (gold.dec_change_q == gate.dec_change_q);
    assert (gold.dec_del_mask_q == gate.dec_del_mask_q);
    assert (gold.dec_add_mask_q == gate.dec_add_mask_q);
    assert (gold.dec_put_mask_q == gate.dec_put_mask_q);
    assert (gold.dec_clr_mask_q == gate.dec_clr_mask_q);
    assert (gold.dec_stash_del_q == gate.dec_stash_del_q);
    assert (gold.dec_stash_put_q == gate.dec_stash_put_q);
    assert (gold.dec_stash_add_q == gate.dec_stash_add_q);
    assert (gold.dec_count_inc_q == gate.dec_count_inc_q);
    assert (gold.dec_count_dec_q == gate.dec_count_dec_q);
    assert (gold.dec_add_slot_q == gate.dec_add_slot_q);
    assert (gold.dec_move_to_q == gate.dec_move_to_q);
    assert (gold.dec_move_from_q == gate.dec_move_from_q);
    assert (gold.dec_log_only_q == gate.dec_log_only_q);
    if (loaded) begin
      assert (gold.dec_add_lane_q == gate.dec_add_lane_q);
      assert (gold_plan.add_lane == gate_plan.add_lane);
    end else begin
      for (int l = 0; l < UPD_LANES; l++) begin
        assert (gold.dec_add_mask_q[l] == '0);
      end
    end
  end

endmodule
