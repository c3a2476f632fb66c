module kc_upd_em_tb_mem
  import kc_pkg::*;
  import kc_upd_em_tb_pkg::*;
#(
    parameter longint unsigned SEED = 1
) (
    input logic clk,
    input logic rst_n,
    input int unsigned grant_percent,
    input logic [EM_BANKS-1:0] write_hold,

    input  logic                      upd_tmem_em_mnt_req   [EM_BANKS],
    input  logic                      upd_tmem_em_mnt_write [EM_BANKS],
    input  logic       [EM_ROW_W-1:0] upd_tmem_em_mnt_row   [EM_BANKS],
    input  logic       [EM_SLOTS-1:0] upd_tmem_em_mnt_wmask [EM_BANKS],
    input  kc_em_row_t                upd_tmem_em_mnt_wdata [EM_BANKS],
    output logic                      tmem_upd_em_mnt_gnt   [EM_BANKS],
    output logic                      tmem_upd_em_mnt_rvalid[EM_BANKS],
    output kc_em_row_t                tmem_upd_em_mnt_rdata [EM_BANKS],
    output logic       [EM_SLOTS-1:0] tmem_upd_em_mnt_rerr  [EM_BANKS],
    output logic                      tmem_upd_em_mnt_wdone [EM_BANKS]
);

  localparam int READ_LATENCY = 3;
  localparam int DECODE_CYCLES = 3;

  // decoded slot contents; a poisoned slot keeps its stored data but reads back as uncorrectable
  kc_em_slot_t                slots       [EM_BANKS] [     EM_ROWS] [EM_SLOTS];
  bit                         poison      [EM_BANKS] [     EM_ROWS] [EM_SLOTS];
  int unsigned                write_count;
  int unsigned                read_count;

  tb_rng                      rng;

  kc_em_row_t                 pipe_data   [EM_BANKS] [READ_LATENCY];
  logic        [EM_SLOTS-1:0] pipe_err    [EM_BANKS] [READ_LATENCY];
  bit                         pipe_valid  [EM_BANKS] [READ_LATENCY];

  bit                         wr_busy     [EM_BANKS];
  int                         wr_timer    [EM_BANKS];
  logic        [EM_ROW_W-1:0] wr_row      [EM_BANKS];
  logic        [EM_SLOTS-1:0] wr_mask     [EM_BANKS];
  kc_em_row_t                 wr_data     [EM_BANKS];

  initial begin
    rng = new(SEED);
    write_count = 0;
    read_count = 0;
    foreach (slots[b, r, s]) begin
      slots[b][r][s]  = '0;
      poison[b][r][s] = 1'b0;
    end
  end

  function automatic kc_em_row_t read_row(int b, logic [EM_ROW_W-1:0] r);
    kc_em_row_t row;
    for (int s = 0; s < EM_SLOTS; s++) begin
      row[s] = slots[b][r][s];
      if (poison[b][r][s]) row[s] = row[s] ^ kc_em_slot_t'({rng.next(), rng.next()});
    end
    return row;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < EM_BANKS; b++) begin
        tmem_upd_em_mnt_gnt[b]    <= 1'b0;
        tmem_upd_em_mnt_rvalid[b] <= 1'b0;
        tmem_upd_em_mnt_rdata[b]  <= '0;
        tmem_upd_em_mnt_rerr[b]   <= '0;
        tmem_upd_em_mnt_wdone[b]  <= 1'b0;
        wr_busy[b] = 1'b0;
        for (int p = 0; p < READ_LATENCY; p++) pipe_valid[b][p] = 1'b0;
      end
    end else begin
      for (int b = 0; b < EM_BANKS; b++) begin
        bit taken;
        bit wdone;

        // read pipe
        tmem_upd_em_mnt_rvalid[b] <= pipe_valid[b][READ_LATENCY-1];
        tmem_upd_em_mnt_rdata[b]  <= pipe_valid[b][READ_LATENCY-1] ?
            pipe_data[b][READ_LATENCY-1] : kc_em_row_t'({rng.next(), rng.next(), rng.next(),
                                                         rng.next(), rng.next(), rng.next(),
                                                         rng.next()});
        tmem_upd_em_mnt_rerr[b]   <= pipe_valid[b][READ_LATENCY-1] ? pipe_err[b][READ_LATENCY-1] :
            EM_SLOTS'(rng.next());
        for (int p = READ_LATENCY - 1; p > 0; p--) begin
          pipe_valid[b][p] = pipe_valid[b][p-1];
          pipe_data[b][p]  = pipe_data[b][p-1];
          pipe_err[b][p]   = pipe_err[b][p-1];
        end
        pipe_valid[b][0] = 1'b0;

        // write phase of a read-modify-write needs the port again, and a held bank never gets it
        wdone = 1'b0;
        if (wr_busy[b]) begin
          if (wr_timer[b] > 0) begin
            wr_timer[b]--;
          end else if (!write_hold[b] && rng.chance(grant_percent)) begin
            for (int s = 0; s < EM_SLOTS; s++) begin
              if (wr_mask[b][s]) begin
                slots[b][wr_row[b]][s]  = wr_data[b][s];
                poison[b][wr_row[b]][s] = 1'b0;
              end
            end
            write_count++;
            wr_busy[b] = 1'b0;
            wdone = 1'b1;
          end
        end
        tmem_upd_em_mnt_wdone[b] <= wdone;

        // request taken this cycle
        taken = upd_tmem_em_mnt_req[b] && tmem_upd_em_mnt_gnt[b];
        if (taken && upd_tmem_em_mnt_write[b]) begin
          wr_busy[b]  = 1'b1;
          wr_timer[b] = DECODE_CYCLES;
          wr_row[b]   = upd_tmem_em_mnt_row[b];
          wr_mask[b]  = upd_tmem_em_mnt_wmask[b];
          wr_data[b]  = upd_tmem_em_mnt_wdata[b];
        end else if (taken) begin
          pipe_valid[b][0] = 1'b1;
          pipe_data[b][0]  = read_row(b, upd_tmem_em_mnt_row[b]);
          for (int s = 0; s < EM_SLOTS; s++) begin
            pipe_err[b][0][s] = poison[b][upd_tmem_em_mnt_row[b]][s];
          end
          read_count++;
        end

        // no grant while a write is in flight; otherwise lookups take some cycles at random
        tmem_upd_em_mnt_gnt[b] <= !wr_busy[b] && rng.chance(grant_percent);
      end
    end
  end

endmodule
