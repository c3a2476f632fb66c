module kc_acl_lkp
  import kc_pkg::*;
  import kc_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_acl_key_t keybld_acl_key_s4,
    // only the valid bit and the epoch parity are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_lkp_meta_t keybld_acl_meta_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic keybld_acl_init_s4,

    input kc_acl_group_cfg_t upd_acl_group_cfg[ACL_GROUPS],
    input kc_acl_bank_cfg_t  upd_acl_bank_cfg [ ACL_BANKS],

    output logic                        acl_tmem_lkp_valid [ACL_BANKS],
    output logic        [ACL_ROW_W-1:0] acl_tmem_lkp_row   [ACL_BANKS],
    input  kc_acl_row_t                 tmem_acl_lkp_row_s9[ACL_BANKS],
    input  logic        [ACL_SLOTS-1:0] tmem_acl_lkp_err_s9[ACL_BANKS],

    output logic                             acl_ovf_lkp_valid_s5,
    output logic                             acl_ovf_lkp_wide_s5,
    output logic                             acl_ovf_lkp_parity_s5,
    output logic        [ACL_KEY_WIDE_W-1:0] acl_ovf_lkp_key_s5,
    input  kc_acl_res_t                      ovf_acl_lkp_res_s10,

    output kc_acl_res_t acl_res_s19,

    // winner of every lane, for the hit bits
    output logic                      acl_hit_lane_valid_s11[ACL_LANES],
    output logic [ACL_BANK_IDX_W-1:0] acl_hit_lane_bank_s11 [ACL_LANES],
    output logic [ACL_SLOT_IDX_W-1:0] acl_hit_lane_slot_s11 [ACL_LANES]
);

  localparam int LaneBanks = ACL_BANKS / ACL_LANES;
  localparam int RefreshN = 4;
  localparam int RefreshSteps = ACL_BANKS / RefreshN;
  localparam int RefreshStepW = $clog2(RefreshSteps);
  localparam logic [ACL_KEY_WIDE_W-1:0] NarrowKeyMask = {
    {(ACL_KEY_WIDE_W - ACL_KEY_NARROW_W) {1'b0}}, {ACL_KEY_NARROW_W{1'b1}}
  };

  typedef struct packed {
    logic                      wide;
    logic                      parity;
    logic [ACL_KEY_WIDE_W-1:0] key;
  } acl_lkp_key_t;

  typedef struct packed {
    logic                      parity;
    logic [ACL_KEY_WIDE_W-1:0] key;
  } acl_lkp_cmp_t;

  logic                              acl_active_s4;
  logic                              acl_active_s5;
  logic                              acl_active_s6;
  logic                              acl_active_s7;
  logic                              acl_active_s8;
  logic                              acl_active_s9;
  logic                              acl_active_s10;
  acl_lkp_key_t                      acl_key_c4;
  acl_lkp_key_t                      acl_key_s5;
  acl_lkp_cmp_t                      acl_key_s6;
  acl_lkp_cmp_t                      acl_key_s7;
  acl_lkp_cmp_t                      acl_key_s8;
  acl_lkp_cmp_t                      acl_key_s9;

  logic                              acl_read_s7        [ACL_BANKS];
  logic                              acl_read_s8        [ACL_BANKS];
  logic                              acl_read_s9        [ACL_BANKS];

  logic         [  RefreshStepW-1:0] acl_refresh_step_q;
  logic         [ACL_KEY_WIDE_W-1:0] acl_refresh_mask   [ RefreshN];
  logic         [ACL_KEY_WIDE_W-1:0] acl_bank_mask_q    [ACL_BANKS];

  logic         [     ACL_LANES-1:0] acl_lane_err_s10;
  kc_acl_res_t                       acl_lane_res_s11   [ACL_LANES];

  // a lookup that entered during the init sweep, or with acl off in its profile, reads nothing
  assign acl_active_s4 = keybld_acl_key_s4.valid && keybld_acl_meta_s4.valid && keybld_acl_init_s4;

  // a narrow key keeps its upper half clear, which the hash and the compares rely on
  assign acl_key_c4.wide = keybld_acl_key_s4.wide;
  assign acl_key_c4.parity = keybld_acl_meta_s4.epoch[0];
  assign acl_key_c4.key = keybld_acl_key_s4.wide ? keybld_acl_key_s4.key
      : (keybld_acl_key_s4.key & NarrowKeyMask);

  // key pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_active_s5  <= 1'b0;
      acl_active_s6  <= 1'b0;
      acl_active_s7  <= 1'b0;
      acl_active_s8  <= 1'b0;
      acl_active_s9  <= 1'b0;
      acl_active_s10 <= 1'b0;
    end else begin
      acl_active_s5  <= acl_active_s4;
      acl_active_s6  <= acl_active_s5;
      acl_active_s7  <= acl_active_s6;
      acl_active_s8  <= acl_active_s7;
      acl_active_s9  <= acl_active_s8;
      acl_active_s10 <= acl_active_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (acl_active_s4) begin
      acl_key_s5 <= acl_key_c4;
    end
    if (acl_active_s5) begin
      acl_key_s6.parity <= acl_key_s5.parity;
      acl_key_s6.key    <= acl_key_s5.key;
    end
    if (acl_active_s6) begin
      acl_key_s7 <= acl_key_s6;
    end
    if (acl_active_s7) begin
      acl_key_s8 <= acl_key_s7;
    end
    if (acl_active_s8) begin
      acl_key_s9 <= acl_key_s8;
    end
  end

  // hash, stages 5 and 6
  kc_acl_hash u_hash (
      .clk           (clk),
      .rst_n         (rst_n),
      .hash_key_valid(acl_active_s4),
      .hash_key_wide (acl_key_c4.wide),
      .hash_key      (acl_key_c4.key),
      .hash_group_cfg(upd_acl_group_cfg),
      .hash_bank_cfg (upd_acl_bank_cfg),
      .hash_row_valid(acl_tmem_lkp_valid),
      .hash_row      (acl_tmem_lkp_row)
  );

  // rows read, for the compare three cycles later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        acl_read_s7[b] <= 1'b0;
        acl_read_s8[b] <= 1'b0;
        acl_read_s9[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        acl_read_s7[b] <= acl_tmem_lkp_valid[b];
        acl_read_s8[b] <= acl_read_s7[b];
        acl_read_s9[b] <= acl_read_s8[b];
      end
    end
  end

  // overflow request
  assign acl_ovf_lkp_valid_s5  = acl_active_s5;
  assign acl_ovf_lkp_wide_s5   = acl_key_s5.wide;
  assign acl_ovf_lkp_parity_s5 = acl_key_s5.parity;
  assign acl_ovf_lkp_key_s5    = acl_key_s5.key;

  // bank mask copies
  // a full mask mux per bank would cost 32 times 320 16-way selects, so every bank keeps a copy of its group's
  // mask, refreshed four banks a cycle. a change reaches the compare within eight cycles, which is safe because
  // a group or bank changes only while its banks hold no rules.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_refresh_step_q <= '0;
    end else begin
      acl_refresh_step_q <= acl_refresh_step_q + 1'b1;
    end
  end

  always_comb begin
    logic [ACL_BANK_IDX_W-1:0] bank;
    for (int n = 0; n < RefreshN; n++) begin
      bank = ACL_BANK_IDX_W'(int'(acl_refresh_step_q) * RefreshN + n);
      acl_refresh_mask[n] = upd_acl_group_cfg[upd_acl_bank_cfg[bank].group].mask;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      if (acl_refresh_step_q == RefreshStepW'(b / RefreshN)) begin
        acl_bank_mask_q[b] <= acl_refresh_mask[b%RefreshN];
      end
    end
  end

  // lanes, stages 10 and 11
  for (genvar l = 0; l < ACL_LANES; l++) begin : g_lane
    logic                                read_s9      [LaneBanks];
    logic        [   ACL_KEY_WIDE_W-1:0] mask         [LaneBanks];
    kc_acl_row_t                         row_s9       [LaneBanks];
    logic        [        ACL_SLOTS-1:0] err_s9       [LaneBanks];
    logic        [$clog2(LaneBanks)-1:0] win_bank_s11;

    for (genvar k = 0; k < LaneBanks; k++) begin : g_bank
      assign read_s9[k] = acl_read_s9[l*LaneBanks+k];
      assign mask[k]    = acl_bank_mask_q[l*LaneBanks+k];
      assign row_s9[k]  = tmem_acl_lkp_row_s9[l*LaneBanks+k];
      assign err_s9[k]  = tmem_acl_lkp_err_s9[l*LaneBanks+k];
    end

    kc_acl_lane u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .lane_active_s9   (acl_active_s9),
        .lane_parity_s9   (acl_key_s9.parity),
        .lane_key_s9      (acl_key_s9.key),
        .lane_read_s9     (read_s9),
        .lane_mask        (mask),
        .lane_row_s9      (row_s9),
        .lane_err_s9      (err_s9),
        .lane_err_s10     (acl_lane_err_s10[l]),
        .lane_res_s11     (acl_lane_res_s11[l]),
        .lane_win_bank_s11(win_bank_s11),
        .lane_win_slot_s11(acl_hit_lane_slot_s11[l])
    );

    assign acl_hit_lane_valid_s11[l] = acl_lane_res_s11[l].hit;
    assign acl_hit_lane_bank_s11[l]  = ACL_BANK_IDX_W'(l * LaneBanks) + ACL_BANK_IDX_W'(win_bank_s11);
  end

  // merge, stages 12 to 19
  kc_acl_merge u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .merge_active_s10  (acl_active_s10),
      .merge_lane_err_s10(acl_lane_err_s10),
      .merge_ovf_res_s10 (ovf_acl_lkp_res_s10),
      .merge_lane_res_s11(acl_lane_res_s11),
      .merge_res_s19     (acl_res_s19)
  );

endmodule
