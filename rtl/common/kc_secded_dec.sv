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

  // same position map as kc_secded_enc
  function automatic int data_position(input int index);
    int position;
    int seen;
    position = 2;
    seen = -1;
    while (seen < index) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        seen++;
      end
    end
    return position;
  endfunction

  function automatic logic [DATA_W-1:0][HamW-1:0] data_positions();
    logic [DATA_W-1:0][HamW-1:0] positions;
    for (int j = 0; j < DATA_W; j++) begin
      positions[j] = HamW'(data_position(j));
    end
    return positions;
  endfunction

  localparam logic [DATA_W-1:0][HamW-1:0] DataPosition = data_positions();
  localparam logic [HamW-1:0] SyndromeLast = HamW'(HamLast);

  logic [CW_W-1:0] recoded;
  logic [HamW-1:0] syndrome;
  logic            parity_odd;
  logic            syndrome_in_range;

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

  // correct one data bit
  always_comb begin
    for (int j = 0; j < DATA_W; j++) begin
      data[j] = codeword[j] ^ (parity_odd && (syndrome == DataPosition[j]));
    end
  end

  // an odd word with a syndrome past the last position has three or more errors
  assign corrected = parity_odd && syndrome_in_range;
  assign uncorrectable = parity_odd ? !syndrome_in_range : (syndrome != '0);

endmodule
