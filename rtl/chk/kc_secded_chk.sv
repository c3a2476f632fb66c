module kc_secded_chk #(
    parameter  int SLOT_W  = 64,
    parameter  int SLOTS   = 4,
    localparam int CHECK_W = kc_pkg::secded_check_w(SLOT_W),
    localparam int CW_W    = SLOT_W + CHECK_W
) (
    input logic clk,
    input logic rst_n,

    input logic                         lkp_valid_d2,
    input logic [SLOTS-1:0][  CW_W-1:0] lkp_cw_c3,
    input logic [SLOTS-1:0][SLOT_W-1:0] lkp_data_c3,
    input logic [SLOTS-1:0]             lkp_fix_c3,
    input logic [SLOTS-1:0]             lkp_err_c3,

    input logic                         mnt_valid_d2,
    input logic [SLOTS-1:0][  CW_W-1:0] mnt_cw_c3,
    input logic [SLOTS-1:0][SLOT_W-1:0] mnt_data_c3,
    input logic [SLOTS-1:0]             mnt_fix_c3,
    input logic [SLOTS-1:0]             mnt_err_c3,

    input logic                         mnt_merge_d3,
    input logic [SLOTS-1:0][SLOT_W-1:0] merge_data,
    input logic [SLOTS-1:0][  CW_W-1:0] merge_enc
);

  localparam int HamW = CHECK_W - 1;

  // hamming position of each data bit: every position from 3 up that is not a power of two, in order
  function automatic logic [SLOT_W-1:0][HamW-1:0] chk_positions();
    logic [SLOT_W-1:0][HamW-1:0] positions;
    int                          position;
    position = 2;
    for (int j = 0; j < SLOT_W; j++) begin
      position++;
      if ((position & (position - 1)) == 0) begin
        position++;
      end
      positions[j] = HamW'(position);
    end
    return positions;
  endfunction

  localparam logic [SLOT_W-1:0][HamW-1:0] Position = chk_positions();

  // check bit i covers the data bits whose position has bit i set
  function automatic logic [HamW-1:0][SLOT_W-1:0] chk_parity_mask();
    logic [HamW-1:0][SLOT_W-1:0] mask;
    for (int j = 0; j < SLOT_W; j++) begin
      for (int i = 0; i < HamW; i++) begin
        mask[i][j] = Position[j][i];
      end
    end
    return mask;
  endfunction

  localparam logic [HamW-1:0][SLOT_W-1:0] ParityMask = chk_parity_mask();

  function automatic logic [HamW-1:0] chk_check(input logic [SLOT_W-1:0] data);
    logic [HamW-1:0] check;
    for (int i = 0; i < HamW; i++) begin
      check[i] = ^(data & ParityMask[i]);
    end
    return check;
  endfunction

  function automatic logic [CW_W-1:0] chk_encode(input logic [SLOT_W-1:0] data);
    logic [HamW-1:0] check;
    check = chk_check(data);
    return {^{check, data}, check, data};
  endfunction

  // clean words pass unchanged, a corrected word is one bit away from the codeword of its data, and a word
  // is uncorrectable when its syndrome names no position or its parity is even with a nonzero syndrome
  function automatic logic chk_decode_ok(input logic [CW_W-1:0] received,
                                         input logic [SLOT_W-1:0] data, input logic corrected,
                                         input logic uncorrectable);
    logic [HamW-1:0] syndrome;
    logic            parity_odd;
    logic            named;
    syndrome = chk_check(received[SLOT_W-1:0]) ^ received[SLOT_W+:HamW];
    parity_odd = ^received;
    named = int'(syndrome) <= SLOT_W + HamW;
    if (uncorrectable) begin
      return !corrected && (parity_odd ? !named : syndrome != '0);
    end
    if (corrected) begin
      return parity_odd && named && $countones(chk_encode(data) ^ received) == 1;
    end
    return chk_encode(data) == received;
  endfunction

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic chk_reset_seen = 1'b0;
  logic chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_enc_reference :
    assert property (@(posedge clk) disable iff (!chk_live)
      mnt_merge_d3 |-> merge_enc[s] == chk_encode(
        merge_data[s]
    ));

    a_dec_reference :
    assert property (@(posedge clk) disable iff (!chk_live) lkp_valid_d2 |-> chk_decode_ok(
        lkp_cw_c3[s], lkp_data_c3[s], lkp_fix_c3[s], lkp_err_c3[s]
    ));

    a_mnt_dec_reference :
    assert property (@(posedge clk) disable iff (!chk_live) mnt_valid_d2 |-> chk_decode_ok(
        mnt_cw_c3[s], mnt_data_c3[s], mnt_fix_c3[s], mnt_err_c3[s]
    ));
  end

endmodule
