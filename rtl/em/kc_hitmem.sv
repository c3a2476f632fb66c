module kc_hitmem
  import kc_pkg::*;
#(
    localparam int HitBitsW = 3,
    localparam int HitRowW  = EM_SLOTS * HitBitsW,
    localparam int HitAddrW = EM_BANK_IDX_W + EM_ROW_W
) (
    input logic clk,
    input logic rst_n,

    // only the hit flag and its location are used
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_em_res_t em_res_s13,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       em_hitmem_wide_s13,

    input logic           upd_hitmem_clr_valid,
    // the request valid stands for the location's own valid bit
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_em_hit_loc_t upd_hitmem_clr_loc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           upd_hitmem_clr_wide,

    output logic hitmem_host_hit_drop,

    input  logic                scan_hitmem_req,
    input  logic                scan_hitmem_stash,
    input  logic                scan_hitmem_age,
    input  logic [HitAddrW-1:0] scan_hitmem_addr,
    output logic                hitmem_scan_gnt,
    output logic                hitmem_scan_rvalid,
    output logic [ HitRowW-1:0] hitmem_scan_rdata
);

  localparam int HitDepth = EM_BANKS * EM_ROWS;
  // a hit leaves the slot with its hit bit set and its age at zero
  localparam logic [HitBitsW-1:0] HitBitsSet = 3'b001;
  localparam logic [HitBitsW-1:0] HitBitsClear = 3'b000;
  localparam int HitFlag = 0;
  localparam int AgeLsb = 1;
  localparam int AgeW = HitBitsW - 1;
  localparam logic [AgeW-1:0] AgeMax = '1;

  // one scan step: a hit clears to age 0, otherwise the age counts up to its maximum
  function automatic logic [HitBitsW-1:0] hit_aged(input logic [HitBitsW-1:0] bits);
    logic [AgeW-1:0] age;
    age = bits[AgeLsb+:AgeW];
    if (bits[HitFlag]) begin
      age = '0;
    end else if (age != AgeMax) begin
      age = age + 1'b1;
    end
    return {age, 1'b0};
  endfunction

  logic                          hit_set_req;
  logic                          hit_clr_req;
  logic                          hit_op_valid;
  logic                          hit_op_set;
  kc_em_hit_loc_t                hit_op_loc;
  logic                          hit_op_wide;
  logic           [EM_SLOTS-1:0] hit_op_mask;
  logic                          hit_row_op;
  logic                          hit_stash_op;
  logic                          hit_scan_row;
  logic                          hit_scan_stash;
  logic                          hit_scan_stash_age;
  logic           [HitBitsW-1:0] hit_scan_stash_bits;
  logic           [HitBitsW-1:0] hit_scan_stash_next;

  logic           [HitBitsW-1:0] hit_stash_bits_q    [STASH_N];

  logic                          sram_re;
  logic           [HitAddrW-1:0] sram_raddr;
  logic           [ HitRowW-1:0] sram_rdata;
  logic                          sram_we;
  logic           [HitAddrW-1:0] sram_waddr;
  logic           [ HitRowW-1:0] sram_wdata;

  logic                          hit_mod_valid;
  logic                          hit_mod_write;
  logic                          hit_mod_set;
  logic                          hit_mod_stash;
  logic                          hit_mod_scan;
  logic                          hit_mod_age;
  logic           [HitAddrW-1:0] hit_mod_addr;
  logic           [EM_SLOTS-1:0] hit_mod_mask;
  logic           [HitBitsW-1:0] hit_mod_stash_bits;
  logic                          hit_mod_forward;
  logic           [ HitRowW-1:0] hit_mod_base;
  logic           [ HitRowW-1:0] hit_mod_data;

  logic                          hit_wr_scan;
  logic                          hit_wr_write;
  logic           [HitAddrW-1:0] hit_wr_addr;
  logic           [ HitRowW-1:0] hit_wr_data;

  // request select, the engine clear first
  assign hit_set_req  = em_res_s13.hit && em_res_s13.loc.valid;
  assign hit_clr_req  = upd_hitmem_clr_valid;
  assign hit_op_valid = hit_set_req || hit_clr_req;
  assign hit_op_set   = !hit_clr_req;

  always_comb begin
    hit_op_loc       = hit_clr_req ? upd_hitmem_clr_loc : em_res_s13.loc;
    hit_op_loc.valid = hit_op_valid;
  end

  assign hit_op_wide  = hit_clr_req ? upd_hitmem_clr_wide : em_hitmem_wide_s13;
  assign hit_row_op   = hit_op_loc.valid && !hit_op_loc.stash;
  assign hit_stash_op = hit_op_loc.valid && hit_op_loc.stash;

  always_comb begin
    for (int s = 0; s < EM_SLOTS; s++) begin
      if (hit_op_wide) begin
        hit_op_mask[s] = (hit_op_loc.slot[EM_SLOT_IDX_W-1:1] == (EM_SLOT_IDX_W - 1)'(s / 2));
      end else begin
        hit_op_mask[s] = (hit_op_loc.slot == EM_SLOT_IDX_W'(s));
      end
    end
  end

  // the scan only gets cycles without a hit set or a clear
  assign hitmem_scan_gnt = scan_hitmem_req && !hit_op_valid;
  assign hit_scan_row    = hitmem_scan_gnt && !scan_hitmem_stash;
  assign hit_scan_stash  = hitmem_scan_gnt && scan_hitmem_stash;

  // stash step
  assign hit_scan_stash_age  = hit_scan_stash && scan_hitmem_age;
  assign hit_scan_stash_bits = hit_stash_bits_q[scan_hitmem_addr[STASH_IDX_W-1:0]];

  always_comb begin
    hit_scan_stash_next = hit_scan_stash_bits;
    if (hit_scan_stash_age) begin
      hit_scan_stash_next = hit_aged(hit_scan_stash_bits);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hitmem_host_hit_drop <= 1'b0;
    end else begin
      hitmem_host_hit_drop <= hit_set_req && hit_clr_req;
    end
  end

  // stash bits, aged in the cycle of the grant because no hit update can meet it there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < STASH_N; i++) begin
        hit_stash_bits_q[i] <= HitBitsClear;
      end
    end else if (hit_stash_op) begin
      hit_stash_bits_q[hit_op_loc.stash_idx] <= hit_op_set ? HitBitsSet : HitBitsClear;
    end else if (hit_scan_stash_age) begin
      hit_stash_bits_q[scan_hitmem_addr[STASH_IDX_W-1:0]] <= hit_scan_stash_next;
    end
  end

  // row read
  assign sram_re    = hit_row_op || hit_scan_row;
  assign sram_raddr = hit_row_op ? {hit_op_loc.bank, hit_op_loc.row} : scan_hitmem_addr;

  kc_sram_1r1w #(
      .WIDTH(HitRowW),
      .DEPTH(HitDepth)
  ) u_sram (
      .clk  (clk),
      .re   (sram_re),
      .raddr(sram_raddr),
      .rdata(sram_rdata),
      .we   (sram_we),
      .waddr(sram_waddr),
      .wdata(sram_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_mod_valid <= 1'b0;
      hit_mod_write <= 1'b0;
      hit_mod_scan  <= 1'b0;
    end else begin
      hit_mod_valid <= hit_row_op || hitmem_scan_gnt;
      hit_mod_write <= hit_row_op || (hit_scan_row && scan_hitmem_age);
      hit_mod_scan  <= hitmem_scan_gnt;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_row_op || hitmem_scan_gnt) begin
      hit_mod_set        <= hit_op_set;
      hit_mod_stash      <= hit_scan_stash;
      hit_mod_age        <= hit_scan_row && scan_hitmem_age;
      hit_mod_addr       <= sram_raddr;
      hit_mod_mask       <= hit_row_op ? hit_op_mask : '0;
      hit_mod_stash_bits <= hit_scan_stash_next;
    end
  end

  // the row being written this cycle was read before its write, so its data comes from the write stage. A row
  // written one cycle later is covered by the wrapper's write-first bypass.
  assign hit_mod_forward = hit_wr_write && (hit_wr_addr == hit_mod_addr);

  always_comb begin
    if (hit_mod_stash) begin
      hit_mod_base = HitRowW'(hit_mod_stash_bits);
    end else if (hit_mod_forward) begin
      hit_mod_base = hit_wr_data;
    end else begin
      hit_mod_base = sram_rdata;
    end
    for (int s = 0; s < EM_SLOTS; s++) begin
      if (hit_mod_mask[s]) begin
        hit_mod_data[s*HitBitsW+:HitBitsW] = hit_mod_set ? HitBitsSet : HitBitsClear;
      end else if (hit_mod_age) begin
        hit_mod_data[s*HitBitsW+:HitBitsW] = hit_aged(hit_mod_base[s*HitBitsW+:HitBitsW]);
      end else begin
        hit_mod_data[s*HitBitsW+:HitBitsW] = hit_mod_base[s*HitBitsW+:HitBitsW];
      end
    end
  end

  // row write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_wr_scan  <= 1'b0;
      hit_wr_write <= 1'b0;
    end else begin
      hit_wr_scan  <= hit_mod_valid && hit_mod_scan;
      hit_wr_write <= hit_mod_valid && hit_mod_write;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_mod_valid) begin
      hit_wr_addr <= hit_mod_addr;
      hit_wr_data <= hit_mod_data;
    end
  end

  assign sram_we            = hit_wr_write;
  assign sram_waddr         = hit_wr_addr;
  assign sram_wdata         = hit_wr_data;
  assign hitmem_scan_rvalid = hit_wr_scan;
  assign hitmem_scan_rdata  = hit_wr_data;

endmodule
