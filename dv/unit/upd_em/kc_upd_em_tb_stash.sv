module kc_upd_em_tb_stash
  import kc_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              upd_stash_we,
    input  logic            [STASH_IDX_W-1:0] upd_stash_idx,
    input  kc_stash_entry_t                   upd_stash_entry,
    input  logic                              upd_stash_settle,
    input  logic                              upd_stash_abort,
    output kc_stash_entry_t                   stash_upd_entries[STASH_N]
);

  kc_stash_entry_t entries      [STASH_N];
  int unsigned     write_count;
  int unsigned     settle_count;
  int unsigned     abort_count;

  // as in kc_em_stash, payloads are not reset and an emptied entry keeps its old payload
  initial begin
    write_count  = 0;
    settle_count = 0;
    abort_count  = 0;
    foreach (entries[i]) begin
      entries[i]       = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      entries[i].state = ST_EMPTY;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (entries[i]) begin
        entries[i].state     <= ST_EMPTY;
        entries[i].tag       <= 1'b0;
        entries[i].wide      <= 1'b0;
        entries[i].is_static <= 1'b0;
        entries[i].move_copy <= 1'b0;
      end
    end else begin
      if (upd_stash_settle) settle_count++;
      if (upd_stash_abort) abort_count++;
      if (upd_stash_we) write_count++;
      foreach (entries[i]) begin
        if (upd_stash_we && (upd_stash_idx == STASH_IDX_W'(i))) begin
          entries[i] <= upd_stash_entry;
        end else if (upd_stash_settle) begin
          if (entries[i].state == ST_PEND_ADD) entries[i].state <= ST_VALID;
          else if (entries[i].state == ST_PEND_DEL) entries[i].state <= ST_EMPTY;
        end else if (upd_stash_abort) begin
          if (entries[i].state == ST_PEND_ADD) entries[i].state <= ST_EMPTY;
          else if (entries[i].state == ST_PEND_DEL) entries[i].state <= ST_VALID;
        end
      end
    end
  end

  assign stash_upd_entries = entries;

endmodule
