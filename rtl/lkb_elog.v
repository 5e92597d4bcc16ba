// Lakebed-PKA error log
//
// Sixteen 64-bit entries held as a shift register, newest at index 0. Every cycle all new
// entries are shifted in together, the first input being the oldest, so alarms of one cycle
// keep their priority order. An alarm entry is written as pending and gets its action when
// lkb_fmgr resolves the event it belongs to, which it names by a one-bit event id.

`include "lkb_defs.vh"

module lkb_elog #(
    parameter NUM_IN = 6
) (
    input wire clk,
    input wire rst_n,

    // New entries
    input wire [            NUM_IN-1:0] in_valid,
    input wire [NUM_IN*`LKB_ELOG_W-1:0] in_entry,
    input wire [            NUM_IN-1:0] in_pending,
    input wire                          in_id,

    // Action patch of one event's pending entries
    input wire                   patch_valid,
    input wire                   patch_id,
    input wire                   patch_fixed,
    input wire [ `LKB_ACT_W-1:0] patch_action,
    input wire [            1:0] patch_retire,
    input wire [2*`LKB_PE_W-1:0] patch_pe,

    // Read port
    input  wire [            3:0] elog_sel,
    output wire [`LKB_ELOG_W-1:0] elog_data,
    output wire [            4:0] elog_count
);

  localparam DEPTH = `LKB_ELOG_DEPTH;
  localparam EW = `LKB_ELOG_W;
  localparam CNT_W = $clog2(NUM_IN + 1);
  localparam [4:0] FULL = DEPTH;

  // Entry fields
  localparam ENT_SRC = 0;
  localparam ENT_ACT = 4;
  localparam ENT_CHAIN = 7;
  localparam ENT_PE = 8;

  reg     [   DEPTH*EW-1:0] entry_reg;
  reg     [   DEPTH*EW-1:0] entry_next;
  reg     [      DEPTH-1:0] pending_reg;
  reg     [      DEPTH-1:0] pending_next;
  reg     [      DEPTH-1:0] id_reg;
  reg     [      DEPTH-1:0] id_next;
  reg     [            4:0] count_reg;
  reg     [            4:0] count_next;

  reg     [      CNT_W-1:0] new_count;
  reg     [      CNT_W-1:0] position     [0:NUM_IN-1];
  reg     [         EW-1:0] new_entry;
  reg                       new_pending;
  reg     [         EW-1:0] old_entry;
  reg                       old_pending;
  reg                       old_id;
  reg     [         EW-1:0] cur_entry;
  reg     [`LKB_ASRC_W-1:0] cur_src;
  reg                       cur_chain;
  reg     [  `LKB_PE_W-1:0] cur_pe;
  reg                       cur_pe_src;
  reg     [ `LKB_ACT_W-1:0] cur_action;
  reg     [            5:0] count_sum;
  integer                   i;
  integer                   j;
  integer                   k;
  integer                   n;

  // Position of each new entry, counted from the newest
  always @* begin
    new_count = {CNT_W{1'b0}};
    for (n = NUM_IN - 1; n >= 0; n = n - 1) begin
      position[n] = new_count;
      new_count   = new_count + {{(CNT_W - 1) {1'b0}}, in_valid[n]};
    end
  end

  // Shift, insert and patch
  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      new_entry   = {EW{1'b0}};
      new_pending = 1'b0;
      for (j = 0; j < NUM_IN; j = j + 1) begin
        if (in_valid[j] && {{(32 - CNT_W) {1'b0}}, position[j]} == i) begin
          new_entry   = new_entry | in_entry[j*EW+:EW];
          new_pending = new_pending | in_pending[j];
        end
      end

      old_entry   = entry_reg[i*EW+:EW];
      old_pending = pending_reg[i];
      old_id      = id_reg[i];
      for (k = 1; k <= NUM_IN; k = k + 1) begin
        if ({{(32 - CNT_W) {1'b0}}, new_count} == k) begin
          old_entry   = entry_reg[((i>=k)?(i-k) : 0)*EW+:EW];
          old_pending = pending_reg[(i>=k)?(i-k) : 0];
          old_id      = id_reg[(i>=k)?(i-k) : 0];
        end
      end

      if (i < new_count) begin
        cur_entry       = new_entry;
        pending_next[i] = new_pending;
        id_next[i]      = in_id;
      end else begin
        cur_entry       = old_entry;
        pending_next[i] = old_pending;
        id_next[i]      = old_id;
      end

      cur_src    = cur_entry[ENT_SRC+:`LKB_ASRC_W];
      cur_chain  = cur_entry[ENT_CHAIN];
      cur_pe     = cur_entry[ENT_PE+:`LKB_PE_W];
      cur_pe_src = (cur_src >= `LKB_ASRC_PE_CSA) && (cur_src <= `LKB_ASRC_PE_PASS);
      if (patch_fixed) begin
        cur_action = patch_action;
      end else if (cur_src == `LKB_ASRC_SEQ) begin
        cur_action = `LKB_ACT_ROLLBACK;
      end else if (patch_retire[cur_chain] && cur_pe_src &&
                   cur_pe == patch_pe[cur_chain*`LKB_PE_W+:`LKB_PE_W]) begin
        cur_action = `LKB_ACT_RETIRE;
      end else begin
        cur_action = `LKB_ACT_RETRY;
      end

      if (patch_valid && pending_next[i] && id_next[i] == patch_id) begin
        cur_entry[ENT_ACT+:`LKB_ACT_W] = cur_action;
        pending_next[i] = 1'b0;
      end
      entry_next[i*EW+:EW] = cur_entry;
    end

    count_sum  = {1'b0, count_reg} + {{(6 - CNT_W) {1'b0}}, new_count};
    count_next = (count_sum >= {1'b0, FULL}) ? FULL : count_sum[4:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_reg   <= {(DEPTH * EW) {1'b0}};
      pending_reg <= {DEPTH{1'b0}};
      id_reg      <= {DEPTH{1'b0}};
      count_reg   <= 5'd0;
    end else begin
      entry_reg   <= entry_next;
      pending_reg <= pending_next;
      id_reg      <= id_next;
      count_reg   <= count_next;
    end
  end

  // Read, zero past the valid entries
  assign elog_data  = ({1'b0, elog_sel} < count_reg) ? entry_reg[elog_sel*EW+:EW] : {EW{1'b0}};
  assign elog_count = count_reg;

endmodule
