module kc_acl_hit
  import kc_pkg::*;
  import kc_upd_acl_pkg::*;
#(
    localparam int WORD_W     = AXIL_DATA_W,
    localparam int BANK_WORDS = ACL_ROWS * ACL_SLOTS / WORD_W,
    localparam int OVF_WORDS  = ACL_OVF_N / WORD_W,
    localparam int WORDS      = ACL_BANKS * BANK_WORDS + OVF_WORDS,
    localparam int WORD_IDX_W = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    // rows read by lookups, five cycles ahead of the lane winners
    input logic                 acl_tmem_lkp_valid[ACL_BANKS],
    input logic [ACL_ROW_W-1:0] acl_tmem_lkp_row  [ACL_BANKS],

    input logic                      acl_hit_lane_valid_s11[ACL_LANES],
    input logic [ACL_BANK_IDX_W-1:0] acl_hit_lane_bank_s11 [ACL_LANES],
    input logic [ACL_SLOT_IDX_W-1:0] acl_hit_lane_slot_s11 [ACL_LANES],

    // the overflow index is only read with a hit
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_acl_res_t                     ovf_acl_lkp_res_s10,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [ACL_OVF_IDX_W-1:0] ovf_acl_lkp_idx_s10,

    input logic                            upd_aclhit_clr_valid,
    input kc_upd_acl_loc_t                 upd_aclhit_clr_loc,
    input logic            [ACL_ROW_W-1:0] upd_aclhit_clr_row,

    input  logic                  host_aclhit_rd_valid,
    input  logic                  host_aclhit_rd_clear,
    input  logic [WORD_IDX_W-1:0] host_aclhit_rd_word,
    output logic                  aclhit_host_rd_done,
    output logic [    WORD_W-1:0] aclhit_host_rd_data
);

  localparam int RowPipe = 5;
  localparam int BankBits = ACL_ROWS * ACL_SLOTS;
  localparam int BankWordIdxW = $clog2(BANK_WORDS);
  localparam int OvfWordIdxW = $clog2(OVF_WORDS);
  localparam int LaneBanks = ACL_BANKS / ACL_LANES;

  typedef struct packed {
    logic                      valid;
    logic [ACL_ROW_W-1:0]      row;
    logic [ACL_SLOT_IDX_W-1:0] slot;
  } acl_hit_set_t;

  logic         [     ACL_ROW_W-1:0] hit_row_q        [  RowPipe] [ACL_BANKS];
  acl_hit_set_t                      hit_set_c11      [ACL_BANKS];
  logic                              hit_set_valid_s12[ACL_BANKS];
  // the valid copy in the struct is not used past the set stage
  /* verilator lint_off UNUSEDSIGNAL */
  acl_hit_set_t                      hit_set_s12      [ACL_BANKS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              hit_ovf_set_s11;
  logic         [ ACL_OVF_IDX_W-1:0] hit_ovf_idx_s11;

  logic         [      BankBits-1:0] hit_bank_q       [ACL_BANKS];
  logic         [     ACL_OVF_N-1:0] hit_ovf_q;
  logic         [      BankBits-1:0] hit_bank_set     [ACL_BANKS];
  logic         [      BankBits-1:0] hit_bank_clr     [ACL_BANKS];
  logic         [     ACL_OVF_N-1:0] hit_ovf_set;
  logic         [     ACL_OVF_N-1:0] hit_ovf_clr;

  logic                              rd_pend_q;
  logic                              rd_clear_q;
  logic         [    WORD_IDX_W-1:0] rd_word_q;
  logic                              rd_none;
  logic                              rd_ovf;
  logic         [ACL_BANK_IDX_W-1:0] rd_bank;
  logic         [  BankWordIdxW-1:0] rd_bank_word;
  logic         [   OvfWordIdxW-1:0] rd_ovf_word;
  logic         [        WORD_W-1:0] rd_data_c;

  // rows of the lookup, kept until its lane winners are known
  always_ff @(posedge clk) begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      if (acl_tmem_lkp_valid[b]) begin
        hit_row_q[0][b] <= acl_tmem_lkp_row[b];
      end
      for (int p = 1; p < RowPipe; p++) begin
        hit_row_q[p][b] <= hit_row_q[p-1][b];
      end
    end
  end

  // lane winners, at most one per bank
  always_comb begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      hit_set_c11[b] = '0;
      hit_set_c11[b].row = hit_row_q[RowPipe-1][b];
      hit_set_c11[b].slot = acl_hit_lane_slot_s11[b/LaneBanks];
      hit_set_c11[b].valid = acl_hit_lane_valid_s11[b/LaneBanks] &&
          (acl_hit_lane_bank_s11[b/LaneBanks] == ACL_BANK_IDX_W'(b));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_ovf_set_s11 <= 1'b0;
      for (int b = 0; b < ACL_BANKS; b++) begin
        hit_set_valid_s12[b] <= 1'b0;
      end
    end else begin
      hit_ovf_set_s11 <= ovf_acl_lkp_res_s10.hit;
      for (int b = 0; b < ACL_BANKS; b++) begin
        hit_set_valid_s12[b] <= hit_set_c11[b].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ovf_acl_lkp_res_s10.hit) begin
      hit_ovf_idx_s11 <= ovf_acl_lkp_idx_s10;
    end
    for (int b = 0; b < ACL_BANKS; b++) begin
      if (hit_set_c11[b].valid) begin
        hit_set_s12[b] <= hit_set_c11[b];
      end
    end
  end

  // read word decode
  assign rd_none      = rd_word_q >= WORD_IDX_W'(WORDS);
  assign rd_ovf       = !rd_none && (rd_word_q >= WORD_IDX_W'(ACL_BANKS * BANK_WORDS));
  assign rd_bank      = rd_word_q[BankWordIdxW+:ACL_BANK_IDX_W];
  assign rd_bank_word = rd_word_q[BankWordIdxW-1:0];
  assign rd_ovf_word  = rd_word_q[OvfWordIdxW-1:0];

  // set and clear masks; a set of the same cycle survives a clear-on-read, the placement clear wins
  always_comb begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      hit_bank_set[b] = '0;
      hit_bank_clr[b] = '0;
      if (hit_set_valid_s12[b]) begin
        hit_bank_set[b][int'(hit_set_s12[b].row)*ACL_SLOTS+int'(hit_set_s12[b].slot)] = 1'b1;
      end
      if (rd_pend_q && rd_clear_q && !rd_ovf && !rd_none && (rd_bank == ACL_BANK_IDX_W'(b))) begin
        hit_bank_clr[b][int'(rd_bank_word)*WORD_W+:WORD_W] = '1;
      end
    end
    hit_ovf_set = '0;
    hit_ovf_clr = '0;
    if (hit_ovf_set_s11) begin
      hit_ovf_set[hit_ovf_idx_s11] = 1'b1;
    end
    if (rd_pend_q && rd_clear_q && rd_ovf) begin
      hit_ovf_clr[int'(rd_ovf_word)*WORD_W+:WORD_W] = '1;
    end
    if (upd_aclhit_clr_valid && upd_aclhit_clr_loc.overflow) begin
      hit_ovf_set[upd_aclhit_clr_loc.index] = 1'b0;
      hit_ovf_clr[upd_aclhit_clr_loc.index] = 1'b1;
    end else if (upd_aclhit_clr_valid) begin
      hit_bank_set[upd_aclhit_clr_loc.bank][int'(upd_aclhit_clr_row)*ACL_SLOTS+
                                            int'(upd_aclhit_clr_loc.slot)] = 1'b0;
      hit_bank_clr[upd_aclhit_clr_loc.bank][int'(upd_aclhit_clr_row)*ACL_SLOTS+
                                            int'(upd_aclhit_clr_loc.slot)] = 1'b1;
    end
  end

  // hit bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        hit_bank_q[b] <= '0;
      end
      hit_ovf_q <= '0;
    end else begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        hit_bank_q[b] <= (hit_bank_q[b] & ~hit_bank_clr[b]) | hit_bank_set[b];
      end
      hit_ovf_q <= (hit_ovf_q & ~hit_ovf_clr) | hit_ovf_set;
    end
  end

  // host read, one word a request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend_q  <= 1'b0;
      rd_clear_q <= 1'b0;
      rd_word_q  <= '0;
    end else begin
      rd_pend_q <= host_aclhit_rd_valid;
      if (host_aclhit_rd_valid) begin
        rd_clear_q <= host_aclhit_rd_clear;
        rd_word_q  <= host_aclhit_rd_word;
      end
    end
  end

  always_comb begin
    logic [BankBits-1:0] bank_bits;
    bank_bits = hit_bank_q[rd_bank];
    rd_data_c = bank_bits[int'(rd_bank_word)*WORD_W+:WORD_W];
    if (rd_ovf) begin
      rd_data_c = hit_ovf_q[int'(rd_ovf_word)*WORD_W+:WORD_W];
    end else if (rd_none) begin
      rd_data_c = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aclhit_host_rd_done <= 1'b0;
      aclhit_host_rd_data <= '0;
    end else begin
      aclhit_host_rd_done <= rd_pend_q;
      if (rd_pend_q) begin
        aclhit_host_rd_data <= rd_data_c;
      end
    end
  end

endmodule
