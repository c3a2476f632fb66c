module kc_upd_aged
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           ctrl_aged_take,
    input kc_em_hit_loc_t scan_ctrl_aged_loc,

    output logic                      aged_tmem_em_mnt_req   [EM_BANKS],
    output logic       [EM_ROW_W-1:0] aged_tmem_em_mnt_row,
    input  logic                      tmem_aged_em_mnt_gnt   [EM_BANKS],
    input  logic                      tmem_aged_em_mnt_rvalid[EM_BANKS],
    input  kc_em_row_t                tmem_upd_em_mnt_rdata  [EM_BANKS],
    input  logic       [EM_SLOTS-1:0] tmem_upd_em_mnt_rerr   [EM_BANKS],

    input kc_stash_entry_t stash_upd_entries[STASH_N],

    output logic                     aged_ctrl_read,
    output logic                     aged_ctrl_done,
    output logic                     aged_ctrl_keep,
    output logic [EM_KEY_WIDE_W-1:0] aged_ctrl_key,
    output logic                     aged_ctrl_wide,
    output logic                     aged_ctrl_stash
);

  typedef enum logic [1:0] {
    AG_IDLE,
    AG_READ,
    AG_WAIT,
    AG_FILTER
  } kc_upd_aged_state_e;

  typedef struct packed {
    kc_state_e                state;
    logic                     wide;
    logic                     upper;
    logic                     is_static;
    logic                     move_copy;
    logic                     error;
    logic [EM_KEY_WIDE_W-1:0] key;
  } kc_upd_aged_cand_t;

  kc_upd_aged_state_e                     state_q;
  kc_upd_aged_state_e                     state_d;

  logic                                   row_gnt;
  logic                                   row_rvalid;
  logic               [EM_SLOT_IDX_W-1:0] pair_idx;
  // every offer is valid, and the result and tags of a candidate are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  kc_em_hit_loc_t                         loc_q;
  kc_em_slot_t                            row_slot;
  kc_em_slot_t                            row_pair;
  kc_stash_entry_t                        stash_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  kc_upd_aged_cand_t                      cand_d;
  kc_upd_aged_cand_t                      cand_q;
  logic                                   cand_load;

  assign row_gnt    = tmem_aged_em_mnt_gnt[loc_q.bank];
  assign row_rvalid = tmem_aged_em_mnt_rvalid[loc_q.bank];

  // state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      AG_IDLE:   if (ctrl_aged_take) state_d = AG_READ;
      AG_READ: begin
        if (loc_q.stash) state_d = AG_FILTER;
        else if (row_gnt) state_d = AG_WAIT;
      end
      AG_WAIT:   if (row_rvalid) state_d = AG_FILTER;
      AG_FILTER: state_d = AG_IDLE;
      default:   state_d = AG_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AG_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loc_q <= '0;
    end else if (ctrl_aged_take && (state_q == AG_IDLE)) begin
      loc_q <= scan_ctrl_aged_loc;
    end
  end

  // one read of the named row
  always_comb begin
    for (int b = 0; b < EM_BANKS; b++) begin
      aged_tmem_em_mnt_req[b] = (state_q == AG_READ) && !loc_q.stash &&
          (loc_q.bank == EM_BANK_IDX_W'(b));
    end
  end

  assign aged_tmem_em_mnt_row = loc_q.row;

  // the named slot and the other half of its pair; the even slot of a wide pair holds key[143:72]
  assign pair_idx = loc_q.slot | EM_SLOT_IDX_W'(1);
  assign row_slot = tmem_upd_em_mnt_rdata[loc_q.bank][loc_q.slot];
  assign row_pair = tmem_upd_em_mnt_rdata[loc_q.bank][pair_idx];
  assign stash_entry = stash_upd_entries[loc_q.stash_idx];

  always_comb begin
    cand_d = '0;
    if (loc_q.stash) begin
      cand_d.state     = stash_entry.state;
      cand_d.wide      = stash_entry.wide;
      cand_d.is_static = stash_entry.is_static;
      cand_d.move_copy = stash_entry.move_copy;
      cand_d.key       = stash_entry.key;
    end else begin
      cand_d.state = row_slot.state;
      cand_d.wide = row_slot.wide;
      cand_d.upper = row_slot.upper;
      cand_d.is_static = row_slot.is_static;
      cand_d.error     = tmem_upd_em_mnt_rerr[loc_q.bank][loc_q.slot] ||
          (row_slot.wide && tmem_upd_em_mnt_rerr[loc_q.bank][pair_idx]);
      cand_d.key = row_slot.wide ? {row_slot.key, row_pair.key} : EM_KEY_WIDE_W'(row_slot.key);
    end
  end

  assign cand_load = ((state_q == AG_READ) && loc_q.stash) || ((state_q == AG_WAIT) && row_rvalid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q <= '0;
    end else if (cand_load) begin
      cand_q <= cand_d;
    end
  end

  // outputs
  assign aged_ctrl_read = (state_q == AG_READ) || (state_q == AG_WAIT);
  assign aged_ctrl_done = (state_q == AG_FILTER);
  assign aged_ctrl_keep  = (cand_q.state == ST_VALID) && !cand_q.is_static && !cand_q.upper &&
      !cand_q.move_copy && !cand_q.error;
  assign aged_ctrl_key = cand_q.key;
  assign aged_ctrl_wide = cand_q.wide;
  assign aged_ctrl_stash = loc_q.stash;

endmodule
