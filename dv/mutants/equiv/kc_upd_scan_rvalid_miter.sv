module kc_upd_scan_rvalid_miter
  import kc_pkg::*;
#(
    localparam int HitBitsW = 3,
    localparam int HitRowW  = EM_SLOTS * HitBitsW,
    localparam int HitAddrW = EM_BANK_IDX_W + EM_ROW_W
) (
    input logic clk,
    input logic rst_n,

    input logic                host_scan_enable,
    input logic [         1:0] host_scan_limit,
    input logic [        31:0] host_scan_interval,
    input logic                host_scan_peek_valid,
    input logic                host_scan_peek_stash,
    input logic [HitAddrW-1:0] host_scan_peek_addr,
    input logic                ctrl_scan_idle,
    input logic                ctrl_scan_aged_ready,
    input logic                hitmem_scan_gnt,
    input logic                gold_rvalid,
    input logic                gate_rvalid,
    input logic [ HitRowW-1:0] hitmem_scan_rdata
);

  typedef struct packed {
    logic                peek_done;
    logic [HitRowW-1:0]  peek_data;
    logic [HitAddrW:0]   cursor;
    logic [15:0]         passes;
    logic                due;
    logic                busy;
    logic                aged_valid;
    kc_em_hit_loc_t      aged_loc;
    logic                req;
    logic                stash;
    logic                age;
    logic [HitAddrW-1:0] addr;
  } scan_out_t;

  scan_out_t gold_out;
  scan_out_t gate_out;
  logic      settled;

  // one scan, twice: gold reads the read valid of the hit memory without the fault, gate that of the copy with it
  kc_upd_scan gold (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_scan_enable    (host_scan_enable),
      .host_scan_limit     (host_scan_limit),
      .host_scan_interval  (host_scan_interval),
      .host_scan_peek_valid(host_scan_peek_valid),
      .host_scan_peek_stash(host_scan_peek_stash),
      .host_scan_peek_addr (host_scan_peek_addr),
      .scan_host_peek_done (gold_out.peek_done),
      .scan_host_peek_data (gold_out.peek_data),
      .scan_host_cursor    (gold_out.cursor),
      .scan_host_passes    (gold_out.passes),
      .ctrl_scan_idle      (ctrl_scan_idle),
      .scan_ctrl_due       (gold_out.due),
      .scan_ctrl_busy      (gold_out.busy),
      .scan_ctrl_aged_valid(gold_out.aged_valid),
      .scan_ctrl_aged_loc  (gold_out.aged_loc),
      .ctrl_scan_aged_ready(ctrl_scan_aged_ready),
      .scan_hitmem_req     (gold_out.req),
      .scan_hitmem_stash   (gold_out.stash),
      .scan_hitmem_age     (gold_out.age),
      .scan_hitmem_addr    (gold_out.addr),
      .hitmem_scan_gnt     (hitmem_scan_gnt),
      .hitmem_scan_rvalid  (gold_rvalid),
      .hitmem_scan_rdata   (hitmem_scan_rdata)
  );

  kc_upd_scan gate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_scan_enable    (host_scan_enable),
      .host_scan_limit     (host_scan_limit),
      .host_scan_interval  (host_scan_interval),
      .host_scan_peek_valid(host_scan_peek_valid),
      .host_scan_peek_stash(host_scan_peek_stash),
      .host_scan_peek_addr (host_scan_peek_addr),
      .scan_host_peek_done (gate_out.peek_done),
      .scan_host_peek_data (gate_out.peek_data),
      .scan_host_cursor    (gate_out.cursor),
      .scan_host_passes    (gate_out.passes),
      .ctrl_scan_idle      (ctrl_scan_idle),
      .scan_ctrl_due       (gate_out.due),
      .scan_ctrl_busy      (gate_out.busy),
      .scan_ctrl_aged_valid(gate_out.aged_valid),
      .scan_ctrl_aged_loc  (gate_out.aged_loc),
      .ctrl_scan_aged_ready(ctrl_scan_aged_ready),
      .scan_hitmem_req     (gate_out.req),
      .scan_hitmem_stash   (gate_out.stash),
      .scan_hitmem_age     (gate_out.age),
      .scan_hitmem_addr    (gate_out.addr),
      .hitmem_scan_gnt     (hitmem_scan_gnt),
      .hitmem_scan_rvalid  (gate_rvalid),
      .hitmem_scan_rdata   (hitmem_scan_rdata)
  );

  // low in reset and in the first cycle after it, high from the second cycle on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  // the two read valids are free in reset and in the first cycle after it, and equal from then on
  always_comb begin
    if (settled) begin
      assume (gold_rvalid == gate_rvalid);
    end
  end

  // every output and every register agrees in every cycle
  always_comb begin
    assert (gold_out == gate_out);
    assert (gold.scan_state == gate.scan_state);
    assert (gold.scan_step_read == gate.scan_step_read);
    assert (gold.scan_fresh == gate.scan_fresh);
    assert (gold.scan_owned == gate.scan_owned);
    assert (gold.scan_wait == gate.scan_wait);
    assert (gold.scan_cursor == gate.scan_cursor);
    assert (gold.scan_passes == gate.scan_passes);
    assert (gold.scan_cand == gate.scan_cand);
    assert (gold.scan_cand_addr == gate.scan_cand_addr);
    assert (gold.scan_cand_stash == gate.scan_cand_stash);
    assert (gold.scan_host_peek_data == gate.scan_host_peek_data);
    assert (gold.scan_host_peek_done == gate.scan_host_peek_done);
    assert (gold.scan_peek_addr == gate.scan_peek_addr);
    assert (gold.scan_peek_pending == gate.scan_peek_pending);
    assert (gold.scan_peek_stash == gate.scan_peek_stash);
  end

endmodule
