module kc_secded_fv #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = kc_pkg::secded_check_w(DATA_W),
    localparam int CW_W    = DATA_W + CHECK_W
) (
    input logic clk,

    input logic [DATA_W-1:0] data,
    input logic [  CW_W-1:0] received
);

  localparam int HamW = CHECK_W - 1;

  logic [  CW_W-1:0] codeword;
  logic [DATA_W-1:0] decoded;
  logic              corrected;
  logic              uncorrectable;
  logic [DATA_W-1:0] clean_decoded;
  logic              clean_corrected;
  logic              clean_uncorrectable;

  logic [  CW_W-1:0] fv_codeword;
  logic [DATA_W-1:0] fv_decoded;
  logic              fv_corrected;
  logic              fv_uncorrectable;

  // hamming position of each data bit: every position from 3 up that is not a power of two, in order
  function automatic logic [DATA_W-1:0][HamW-1:0] fv_positions();
    logic [DATA_W-1:0][HamW-1:0] positions;
    int                          position;
    position = 2;
    for (int j = 0; j < DATA_W; j++) begin
      position++;
      if ((position & (position - 1)) == 0) begin
        position++;
      end
      positions[j] = HamW'(position);
    end
    return positions;
  endfunction

  localparam logic [DATA_W-1:0][HamW-1:0] Position = fv_positions();

  // check bit i covers the data bits whose position has bit i set
  function automatic logic [HamW-1:0][DATA_W-1:0] fv_parity_mask();
    logic [HamW-1:0][DATA_W-1:0] mask;
    for (int j = 0; j < DATA_W; j++) begin
      for (int i = 0; i < HamW; i++) begin
        mask[i][j] = Position[j][i];
      end
    end
    return mask;
  endfunction

  localparam logic [HamW-1:0][DATA_W-1:0] ParityMask = fv_parity_mask();

  kc_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data    (data),
      .codeword(codeword)
  );

  kc_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .codeword     (received),
      .data         (decoded),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  kc_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_clean (
      .codeword     (codeword),
      .data         (clean_decoded),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  // reference code, the overall parity bit on top of the check bits
  always_comb begin
    logic [HamW-1:0] check;
    for (int i = 0; i < HamW; i++) begin
      check[i] = ^(data & ParityMask[i]);
    end
    fv_codeword = {^{check, data}, check, data};
  end

  // reference decoder: the syndrome names the hamming position of a single flipped bit, and the overall
  // parity tells one flipped bit from two
  always_comb begin
    logic [DATA_W-1:0] received_data;
    logic [  HamW-1:0] syndrome;
    logic              parity_odd;
    received_data = received[DATA_W-1:0];
    for (int i = 0; i < HamW; i++) begin
      syndrome[i] = ^(received_data & ParityMask[i]) ^ received[DATA_W+i];
    end
    parity_odd = ^received;
    fv_decoded = received_data;
    for (int j = 0; j < DATA_W; j++) begin
      if (parity_odd && (syndrome == Position[j])) begin
        fv_decoded[j] = !received_data[j];
      end
    end
    fv_corrected = parity_odd && (int'(syndrome) < DATA_W + HamW + 1);
    fv_uncorrectable = parity_odd ? (int'(syndrome) > DATA_W + HamW) : (syndrome != '0);
  end

  a_enc_reference :
  assert property (@(posedge clk) codeword == fv_codeword);

  a_dec_reference :
  assert property (@(posedge clk)
    decoded == fv_decoded && corrected == fv_corrected && uncorrectable == fv_uncorrectable);

  a_clean :
  assert property (@(posedge clk)
    clean_decoded == data && !clean_corrected && !clean_uncorrectable);

endmodule
