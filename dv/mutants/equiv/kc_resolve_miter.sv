module kc_resolve_miter
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_lkp_meta_t               keybld_res_meta_s4,
    input logic                       keybld_res_init_s4,
    input logic         [RANGE_N-1:0] keybld_res_range_hits_s4,
    input logic         [        2:0] keybld_res_enables_s4,
    input logic                       keybld_res_em_first_s4,
    input logic                       keybld_res_em_fallback_s4,
    input kc_em_res_t                 em_res_s13,
    input kc_lpm_res_t                lpm_res_s19,
    input kc_acl_res_t                acl_res_s19
);

  localparam int InStage = 4;
  localparam int EmStage = 13;
  localparam int TableStage = LOOKUP_LATENCY - 3;

  typedef struct packed {
    logic                  valid;
    logic [PV_TAG_W-1:0]   tag;
    kc_res_record_t        record;
    logic                  host_lookup;
    logic                  host_em_hit;
    logic                  host_stash_hit;
    logic                  host_lpm_hit;
    logic                  host_acl_hit;
  } res_out_t;

  res_out_t gold_out;
  res_out_t gate_out;
  logic     result_seen;

  kc_resolve_gold gold (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .keybld_res_meta_s4       (keybld_res_meta_s4),
      .keybld_res_init_s4       (keybld_res_init_s4),
      .keybld_res_range_hits_s4 (keybld_res_range_hits_s4),
      .keybld_res_enables_s4    (keybld_res_enables_s4),
      .keybld_res_em_first_s4   (keybld_res_em_first_s4),
      .keybld_res_em_fallback_s4(keybld_res_em_fallback_s4),
      .em_res_s13               (em_res_s13),
      .lpm_res_s19              (lpm_res_s19),
      .acl_res_s19              (acl_res_s19),
      .res_valid                (gold_out.valid),
      .res_tag                  (gold_out.tag),
      .res_record               (gold_out.record),
      .res_host_lookup          (gold_out.host_lookup),
      .res_host_em_hit          (gold_out.host_em_hit),
      .res_host_stash_hit       (gold_out.host_stash_hit),
      .res_host_lpm_hit         (gold_out.host_lpm_hit),
      .res_host_acl_hit         (gold_out.host_acl_hit)
  );

  kc_resolve gate (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .keybld_res_meta_s4       (keybld_res_meta_s4),
      .keybld_res_init_s4       (keybld_res_init_s4),
      .keybld_res_range_hits_s4 (keybld_res_range_hits_s4),
      .keybld_res_enables_s4    (keybld_res_enables_s4),
      .keybld_res_em_first_s4   (keybld_res_em_first_s4),
      .keybld_res_em_fallback_s4(keybld_res_em_fallback_s4),
      .em_res_s13               (em_res_s13),
      .lpm_res_s19              (lpm_res_s19),
      .acl_res_s19              (acl_res_s19),
      .res_valid                (gate_out.valid),
      .res_tag                  (gate_out.tag),
      .res_record               (gate_out.record),
      .res_host_lookup          (gate_out.host_lookup),
      .res_host_em_hit          (gate_out.host_em_hit),
      .res_host_stash_hit       (gate_out.host_stash_hit),
      .res_host_lpm_hit         (gate_out.host_lpm_hit),
      .res_host_acl_hit         (gate_out.host_acl_hit)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_seen <= 1'b0;
    end else if (gold_out.valid) begin
      result_seen <= 1'b1;
    end
  end

  // every output agrees, res_tag from the first result on; the data flops have no reset, so a stage agrees
  // wherever it holds a lookup
  always_comb begin
    if (rst_n) begin
      assert (gold_out.valid == gate_out.valid);
      assert (gold_out.record == gate_out.record);
      assert (gold_out.host_lookup == gate_out.host_lookup);
      assert (gold_out.host_em_hit == gate_out.host_em_hit);
      assert (gold_out.host_stash_hit == gate_out.host_stash_hit);
      assert (gold_out.host_lpm_hit == gate_out.host_lpm_hit);
      assert (gold_out.host_acl_hit == gate_out.host_acl_hit);
      if (gold_out.valid || result_seen) begin
        assert (gold_out.tag == gate_out.tag);
      end
      for (int s = InStage + 1; s <= TableStage; s++) begin
        assert (gold.res_valid_line[s] == gate.res_valid_line[s]);
        if (gold.res_valid_line[s]) begin
          assert (gold.res_lkp_line[s] == gate.res_lkp_line[s]);
        end
      end
      for (int s = EmStage + 1; s <= TableStage; s++) begin
        if (gold.res_valid_line[s]) begin
          assert (gold.res_em_line[s] == gate.res_em_line[s]);
        end
      end
      assert (gold.res_valid_s20 == gate.res_valid_s20);
      if (gold.res_valid_s20) begin
        assert (gold.res_tag_s20 == gate.res_tag_s20);
        assert (gold.res_record_s20 == gate.res_record_s20);
      end
    end
  end

endmodule
