module kc_resolve
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_lkp_meta_t               keybld_res_meta_s4,
    input logic                       keybld_res_init_s4,
    input logic         [RANGE_N-1:0] keybld_res_range_hits_s4,
    // the lpm and acl enables and the hit location wait for the engines and the aging work that use them
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         [        2:0] keybld_res_enables_s4,
    input kc_em_res_t                 em_res_s13,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                          res_valid,
    output logic           [PV_TAG_W-1:0] res_tag,
    output kc_res_record_t                res_record,
    output logic                          res_host_lookup,
    output logic                          res_host_em_hit,
    output logic                          res_host_stash_hit
);

  localparam int InStage = 4;
  localparam int EmStage = 13;
  localparam int OutStage = LOOKUP_LATENCY - 1;
  // the key builder packs the enables as {em, lpm, acl}
  localparam int EnableEm = 2;

  typedef struct packed {
    logic [PV_TAG_W-1:0]      tag;
    logic [PROFILE_IDX_W-1:0] profile;
    logic [EPOCH_W-1:0]       epoch;
    logic                     init;
    logic                     em_enable;
    logic [RANGE_N-1:0]       range_hits;
  } res_lkp_t;

  typedef struct packed {
    logic                   hit;
    logic                   err;
    logic                   stash;
    logic [EM_RESULT_W-1:0] result;
  } res_em_t;

  logic           res_valid_line  [InStage+1:OutStage-1];
  res_lkp_t       res_lkp_line    [InStage+1:OutStage-1];
  res_em_t        res_em_line     [EmStage+1:OutStage-1];
  res_lkp_t       res_lkp_last;
  res_em_t        res_em_last;
  kc_res_record_t res_record_next;

  // delay lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = InStage + 1; s < OutStage; s++) begin
        res_valid_line[s] <= 1'b0;
      end
    end else begin
      res_valid_line[InStage+1] <= keybld_res_meta_s4.valid;
      for (int s = InStage + 2; s < OutStage; s++) begin
        res_valid_line[s] <= res_valid_line[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (keybld_res_meta_s4.valid) begin
      res_lkp_line[InStage+1].tag        <= keybld_res_meta_s4.tag;
      res_lkp_line[InStage+1].profile    <= keybld_res_meta_s4.profile;
      res_lkp_line[InStage+1].epoch      <= keybld_res_meta_s4.epoch;
      res_lkp_line[InStage+1].init       <= keybld_res_init_s4;
      res_lkp_line[InStage+1].em_enable  <= keybld_res_enables_s4[EnableEm];
      res_lkp_line[InStage+1].range_hits <= keybld_res_range_hits_s4;
    end
    for (int s = InStage + 2; s < OutStage; s++) begin
      if (res_valid_line[s-1]) begin
        res_lkp_line[s] <= res_lkp_line[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid_line[EmStage]) begin
      res_em_line[EmStage+1].hit    <= em_res_s13.hit;
      res_em_line[EmStage+1].err    <= em_res_s13.err;
      res_em_line[EmStage+1].stash  <= em_res_s13.stash;
      res_em_line[EmStage+1].result <= em_res_s13.result;
    end
    for (int s = EmStage + 2; s < OutStage; s++) begin
      if (res_valid_line[s-1]) begin
        res_em_line[s] <= res_em_line[s-1];
      end
    end
  end

  // action record
  assign res_lkp_last = res_lkp_line[OutStage-1];
  assign res_em_last  = res_em_line[OutStage-1];

  always_comb begin
    res_record_next            = '0;
    res_record_next.epoch      = res_lkp_last.epoch;
    res_record_next.profile    = res_lkp_last.profile;
    res_record_next.init_miss  = !res_lkp_last.init;
    res_record_next.em_valid   = res_lkp_last.em_enable;
    res_record_next.em_hit     = res_lkp_last.em_enable && res_lkp_last.init && res_em_last.hit;
    res_record_next.em_stash   = res_record_next.em_hit && res_em_last.stash;
    res_record_next.em_err     = res_lkp_last.em_enable && res_lkp_last.init && res_em_last.err;
    res_record_next.em_result  = res_record_next.em_hit ? res_em_last.result : '0;
    res_record_next.range_hits = res_lkp_last.range_hits;
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid          <= 1'b0;
      res_host_lookup    <= 1'b0;
      res_host_em_hit    <= 1'b0;
      res_host_stash_hit <= 1'b0;
    end else begin
      res_valid          <= res_valid_line[OutStage-1];
      res_host_lookup    <= res_valid_line[OutStage-1];
      res_host_em_hit    <= res_valid_line[OutStage-1] && res_record_next.em_hit;
      res_host_stash_hit <= res_valid_line[OutStage-1] && res_record_next.em_stash;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_tag    <= '0;
      res_record <= '0;
    end else if (res_valid_line[OutStage-1]) begin
      res_tag    <= res_lkp_last.tag;
      res_record <= res_record_next;
    end
  end

endmodule
