module kc_secded_dec #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = kc_pkg::secded_check_w(DATA_W),
    localparam int CW_W    = DATA_W + CHECK_W
) (
    input  logic [  CW_W-1:0] codeword,
    output logic [DATA_W-1:0] data,
    output logic              corrected,
    output logic              uncorrectable
);

  localparam int HamW = CHECK_W - 1;
  localparam int HamLast = DATA_W + HamW;
  localparam logic [HamW-1:0] SyndromeLast = HamW'(HamLast);

  logic [  CW_W-1:0] recoded;
  logic [  HamW-1:0] syndrome;
  logic              parity_odd;
  logic              syndrome_in_range;
  // check-bit positions are never gathered
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ HamLast:0] flip_position;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DATA_W-1:0] flip;

  // syndrome from a re-encode of the received data
  kc_secded_enc #(
      .DATA_W(DATA_W)
  ) u_recode (
      .data    (codeword[DATA_W-1:0]),
      .codeword(recoded)
  );

  assign syndrome = recoded[DATA_W+:HamW] ^ codeword[DATA_W+:HamW];

  // parity of the whole received word, sharing the data parity tree of the re-encode
  assign parity_odd = recoded[CW_W-1] ^ codeword[CW_W-1] ^ (^syndrome);
  assign syndrome_in_range = (syndrome <= SyndromeLast);

  // one-hot error position, gathered back to data order
  // data bits fill the positions between powers of two, so each run 2^k+1 to 2^(k+1)-1 maps to one slice
  assign flip_position = (HamLast + 1)'(parity_odd) << syndrome;

  for (genvar k = 1; k < HamW; k++) begin : g_gather
    localparam int First = (1 << k) - k - 1;
    localparam int Run = (1 << k) - 1;
    localparam int Len = (First + Run > DATA_W) ? DATA_W - First : Run;

    if (First < DATA_W) begin : g_run
      assign flip[First+:Len] = flip_position[(1<<k)+1+:Len];
    end
  end

  assign data = codeword[DATA_W-1:0] ^ flip;

  // an odd word with a syndrome past the last position has three or more errors
  assign corrected = parity_odd && syndrome_in_range;
  assign uncorrectable = parity_odd ? !syndrome_in_range : (syndrome != '0);

endmodule
