module kc_lpm_pick #(
    parameter  int IN_N   = 16,
    parameter  int GROUP  = 4,
    parameter  int LEN_W  = kc_pkg::LPM_KEY_LEN_W,
    parameter  int DATA_W = 8,
    localparam int OUT_N  = IN_N / GROUP
) (
    input  logic [ IN_N-1:0]             pick_in_valid,
    input  logic [ IN_N-1:0][ LEN_W-1:0] pick_in_len,
    input  logic [ IN_N-1:0][DATA_W-1:0] pick_in_data,
    output logic [OUT_N-1:0]             pick_out_valid,
    output logic [OUT_N-1:0][ LEN_W-1:0] pick_out_len,
    output logic [OUT_N-1:0][DATA_W-1:0] pick_out_data
);

  localparam int Nodes = 2 * GROUP;

  // longest valid candidate of each group, the lower index on equal lengths
  for (genvar g = 0; g < OUT_N; g++) begin : g_group
    logic              node_valid[1:Nodes-1];
    logic [ LEN_W-1:0] node_len  [1:Nodes-1];
    logic [DATA_W-1:0] node_data [1:Nodes-1];

    always_comb begin
      for (int i = 0; i < GROUP; i++) begin
        node_valid[GROUP+i] = pick_in_valid[g*GROUP+i];
        node_len[GROUP+i]   = pick_in_len[g*GROUP+i];
        node_data[GROUP+i]  = pick_in_data[g*GROUP+i];
      end
      for (int k = GROUP - 1; k >= 1; k--) begin
        node_valid[k] = node_valid[2*k] || node_valid[2*k+1];
        if (node_valid[2*k] && (!node_valid[2*k+1] || (node_len[2*k] >= node_len[2*k+1]))) begin
          node_len[k]  = node_len[2*k];
          node_data[k] = node_data[2*k];
        end else begin
          node_len[k]  = node_len[2*k+1];
          node_data[k] = node_data[2*k+1];
        end
      end
    end

    assign pick_out_valid[g] = node_valid[1];
    assign pick_out_len[g]   = node_len[1];
    assign pick_out_data[g]  = node_data[1];
  end

endmodule
