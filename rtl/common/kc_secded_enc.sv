module kc_secded_enc #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = kc_pkg::secded_check_w(DATA_W),
    localparam int CW_W    = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data,
    output logic [  CW_W-1:0] codeword
);

  // hamming bits, the overall parity bit comes on top
  localparam int HamW = CHECK_W - 1;

  // data bits take the hamming positions that are not powers of two, from 3 upward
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

  function automatic logic [HamW-1:0][DATA_W-1:0] check_masks();
    logic [HamW-1:0][DATA_W-1:0] masks;
    int position;
    masks = '0;
    for (int j = 0; j < DATA_W; j++) begin
      position = data_position(j);
      for (int i = 0; i < HamW; i++) begin
        masks[i][j] = position[i];
      end
    end
    return masks;
  endfunction

  localparam logic [HamW-1:0][DATA_W-1:0] CheckMask = check_masks();

  logic [HamW-1:0] check;

  always_comb begin
    for (int i = 0; i < HamW; i++) begin
      check[i] = ^(data & CheckMask[i]);
    end
  end

  assign codeword = {^{check, data}, check, data};

endmodule
