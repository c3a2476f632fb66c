module kc_upd_scan
  import kc_pkg::*;
#(
    localparam int HitBitsW = 3,
    localparam int HitRowW  = EM_SLOTS * HitBitsW,
    localparam int HitAddrW = EM_BANK_IDX_W + EM_ROW_W,
    localparam int ScanPosW = HitAddrW + 1
) (
    input logic clk,
    input logic rst_n,

    input logic        host_scan_enable,
    input logic [ 1:0] host_scan_limit,
    input logic [31:0] host_scan_interval,

    input  logic                host_scan_peek_valid,
    input  logic                host_scan_peek_stash,
    input  logic [HitAddrW-1:0] host_scan_peek_addr,
    output logic                scan_host_peek_done,
    output logic [ HitRowW-1:0] scan_host_peek_data,

    output logic [ScanPosW-1:0] scan_host_cursor,
    output logic [        15:0] scan_host_passes,

    input  logic           ctrl_scan_idle,
    output logic           scan_ctrl_due,
    output logic           scan_ctrl_busy,
    output logic           scan_ctrl_aged_valid,
    output kc_em_hit_loc_t scan_ctrl_aged_loc,
    input  logic           ctrl_scan_aged_ready,

    output logic                scan_hitmem_req,
    output logic                scan_hitmem_stash,
    output logic                scan_hitmem_age,
    output logic [HitAddrW-1:0] scan_hitmem_addr,
    input  logic                hitmem_scan_gnt,
    input  logic                hitmem_scan_rvalid,
    input  logic [ HitRowW-1:0] hitmem_scan_rdata
);

  // rows first, then one step per stash entry
  localparam int RowSteps = EM_BANKS * EM_ROWS;
  localparam logic [ScanPosW-1:0] CursorLast = ScanPosW'(RowSteps + STASH_N - 1);
  localparam int AgeLsb = 1;
  localparam int AgeW = HitBitsW - 1;

  typedef enum logic [2:0] {
    ScanWait,
    ScanStep,
    ScanPeek,
    ScanRead,
    ScanOffer
  } kc_scan_state_e;

  kc_scan_state_e                     scan_state;
  logic                               scan_stepping;
  logic                               scan_step_read;
  logic                               scan_fresh;
  logic                               scan_owned;
  logic           [             31:0] scan_wait;
  logic                               scan_wait_done;
  logic           [     ScanPosW-1:0] scan_cursor;
  logic                               scan_cursor_stash;
  logic           [     HitAddrW-1:0] scan_cursor_addr;
  logic           [             15:0] scan_passes;
  logic                               scan_step_gnt;
  logic                               scan_step_end;
  logic                               scan_peek_end;

  // hit-bit window request
  logic                               scan_peek_pending;
  logic                               scan_peek_stash;
  logic           [     HitAddrW-1:0] scan_peek_addr;

  // candidates of the row just aged
  logic           [     EM_SLOTS-1:0] scan_cand_c;
  logic           [     EM_SLOTS-1:0] scan_cand;
  logic                               scan_cand_stash;
  logic           [     HitAddrW-1:0] scan_cand_addr;
  logic           [     EM_SLOTS-1:0] scan_cand_first;
  logic           [EM_SLOT_IDX_W-1:0] scan_cand_slot;
  logic                               scan_offer_take;
  logic                               scan_offer_drop;
  logic           [         AgeW-1:0] scan_age          [EM_SLOTS];

  // cursor
  assign scan_cursor_stash = (scan_cursor >= ScanPosW'(RowSteps));
  assign scan_cursor_addr  = scan_cursor_stash ? HitAddrW'(scan_cursor[STASH_IDX_W-1:0]) :
      scan_cursor[HitAddrW-1:0];

  // hit memory request
  assign scan_stepping = (scan_state == ScanStep);
  assign scan_hitmem_req = (scan_stepping && ctrl_scan_idle && host_scan_enable) ||
      scan_state == ScanPeek;
  assign scan_hitmem_age = scan_stepping;
  assign scan_hitmem_stash = scan_stepping ? scan_cursor_stash : scan_peek_stash;
  assign scan_hitmem_addr = scan_stepping ? scan_cursor_addr : scan_peek_addr;

  assign scan_step_gnt = scan_stepping && hitmem_scan_gnt;
  assign scan_step_end = scan_state == ScanRead && hitmem_scan_rvalid && scan_step_read;

  // a read overtaken by a newer window request is not reported
  assign scan_peek_end = scan_state == ScanRead && hitmem_scan_rvalid && !scan_step_read
      && !scan_peek_pending && !host_scan_peek_valid;

  // candidates
  always_comb begin
    for (int s = 0; s < EM_SLOTS; s++) begin
      scan_age[s]    = hitmem_scan_rdata[s*HitBitsW+AgeLsb+:AgeW];
      scan_cand_c[s] = (scan_age[s] >= host_scan_limit) && (!scan_cand_stash || s == 0);
    end
  end

  assign scan_cand_first = scan_cand & ~(scan_cand - 1'b1);

  always_comb begin
    scan_cand_slot = '0;
    for (int s = 0; s < EM_SLOTS; s++) begin
      if (scan_cand_first[s]) begin
        scan_cand_slot = EM_SLOT_IDX_W'(s);
      end
    end
  end

  // the controller leaves idle only to take an offer, so a busy controller that took none has started other work
  assign scan_offer_take = scan_ctrl_aged_valid && ctrl_scan_aged_ready;
  assign scan_offer_drop = scan_state == ScanOffer && !ctrl_scan_idle && !scan_owned;

  // turn requests to the controller: a step that is due, then the step's read and offers
  assign scan_ctrl_busy  = (scan_state == ScanRead && scan_step_read) || scan_state == ScanOffer;
  assign scan_ctrl_due   = host_scan_enable && scan_wait_done && !scan_ctrl_busy;

  // state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_state     <= ScanWait;
      scan_step_read <= 1'b0;
    end else begin
      case (scan_state)
        ScanWait: begin
          if (scan_peek_pending) begin
            scan_state <= ScanPeek;
          end else if (host_scan_enable && scan_wait_done && ctrl_scan_idle) begin
            scan_state <= ScanStep;
          end
        end
        ScanStep: begin
          if (hitmem_scan_gnt) begin
            scan_state     <= ScanRead;
            scan_step_read <= 1'b1;
          end else if (!ctrl_scan_idle || !host_scan_enable) begin
            scan_state <= ScanWait;
          end
        end
        ScanPeek: begin
          if (hitmem_scan_gnt) begin
            scan_state     <= ScanRead;
            scan_step_read <= 1'b0;
          end
        end
        ScanRead: begin
          if (hitmem_scan_rvalid) begin
            if (scan_step_read && scan_fresh && ctrl_scan_idle && scan_cand_c != '0) begin
              scan_state <= ScanOffer;
            end else begin
              scan_state <= ScanWait;
            end
          end
        end
        ScanOffer: begin
          if (scan_offer_drop || (scan_offer_take && scan_cand == scan_cand_first)) begin
            scan_state <= ScanWait;
          end
        end
        default: scan_state <= ScanWait;
      endcase
    end
  end

  // a step counts only if the controller stayed idle from the grant to the read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_fresh <= 1'b0;
    end else if (scan_step_gnt) begin
      scan_fresh <= 1'b1;
    end else if (scan_state == ScanRead && !ctrl_scan_idle) begin
      scan_fresh <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_owned <= 1'b0;
    end else if (scan_offer_take) begin
      scan_owned <= 1'b1;
    end else if (ctrl_scan_idle) begin
      scan_owned <= 1'b0;
    end
  end

  // step interval
  assign scan_wait_done = (scan_wait == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_wait <= '0;
    end else if (scan_step_gnt) begin
      scan_wait <= host_scan_interval;
    end else if (!scan_wait_done) begin
      scan_wait <= scan_wait - 1'b1;
    end
  end

  // cursor and passes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_cursor <= '0;
      scan_passes <= '0;
    end else if (scan_step_end) begin
      if (scan_cursor == CursorLast) begin
        scan_cursor <= '0;
        scan_passes <= scan_passes + 1'b1;
      end else begin
        scan_cursor <= scan_cursor + 1'b1;
      end
    end
  end

  assign scan_host_cursor = scan_cursor;
  assign scan_host_passes = scan_passes;

  // candidate list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_cand_stash <= 1'b0;
      scan_cand_addr  <= '0;
    end else if (scan_step_gnt) begin
      scan_cand_stash <= scan_cursor_stash;
      scan_cand_addr  <= scan_cursor_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_cand <= '0;
    end else if (scan_step_end) begin
      scan_cand <= scan_cand_c;
    end else if (scan_offer_drop) begin
      scan_cand <= '0;
    end else if (scan_offer_take) begin
      scan_cand <= scan_cand & ~scan_cand_first;
    end
  end

  assign scan_ctrl_aged_valid = (scan_state == ScanOffer);

  always_comb begin
    scan_ctrl_aged_loc           = '0;
    scan_ctrl_aged_loc.valid     = scan_ctrl_aged_valid;
    scan_ctrl_aged_loc.stash     = scan_cand_stash;
    scan_ctrl_aged_loc.bank      = scan_cand_addr[HitAddrW-1:EM_ROW_W];
    scan_ctrl_aged_loc.row       = scan_cand_addr[EM_ROW_W-1:0];
    scan_ctrl_aged_loc.slot      = scan_cand_slot;
    scan_ctrl_aged_loc.stash_idx = scan_cand_addr[STASH_IDX_W-1:0];
    if (scan_cand_stash) begin
      scan_ctrl_aged_loc.bank = '0;
      scan_ctrl_aged_loc.row  = '0;
      scan_ctrl_aged_loc.slot = '0;
    end else begin
      scan_ctrl_aged_loc.stash_idx = '0;
    end
  end

  // hit-bit window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_peek_pending <= 1'b0;
      scan_peek_stash   <= 1'b0;
      scan_peek_addr    <= '0;
    end else if (host_scan_peek_valid) begin
      scan_peek_pending <= 1'b1;
      scan_peek_stash   <= host_scan_peek_stash;
      scan_peek_addr    <= host_scan_peek_addr;
    end else if (scan_state == ScanPeek && hitmem_scan_gnt) begin
      scan_peek_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_host_peek_done <= 1'b0;
    end else begin
      scan_host_peek_done <= scan_peek_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_host_peek_data <= '0;
    end else if (scan_peek_end) begin
      scan_host_peek_data <= hitmem_scan_rdata;
    end
  end

endmodule
