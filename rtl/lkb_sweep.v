// Zero writers of the operand memory: zeroization sweep and slot clear

`include "lkb_defs.vh"

module lkb_sweep (
    input wire clk,
    input wire rst_n,

    input  wire                  sweep_req,
    output wire                  sweep_busy,
    output wire [`LKB_ROW_W-1:0] sweep_row,

    input  wire                   clr_req,
    input  wire [`LKB_BANK_W-1:0] clr_bank,
    input  wire [ `LKB_ROW_W-1:0] clr_row,
    input  wire [ `LKB_LEN_W-1:0] clr_rows,
    output wire                   clr_busy,
    output wire [`LKB_BANK_W-1:0] clear_bank,
    output wire [ `LKB_ROW_W-1:0] clear_row
);

  localparam ROW_W = `LKB_ROW_W;
  localparam BANK_W = `LKB_BANK_W;
  localparam LEN_W = `LKB_LEN_W;
  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};

  reg              sweep_busy_reg;
  reg              sweep_busy_next;
  reg [ ROW_W-1:0] sweep_row_reg;
  reg [ ROW_W-1:0] sweep_row_next;

  reg              clear_busy_reg;
  reg              clear_busy_next;
  reg [BANK_W-1:0] clear_bank_reg;
  reg [BANK_W-1:0] clear_bank_next;
  reg [ ROW_W-1:0] clear_row_reg;
  reg [ ROW_W-1:0] clear_row_next;
  reg [ LEN_W-1:0] clear_left_reg;
  reg [ LEN_W-1:0] clear_left_next;

  assign sweep_busy = sweep_busy_reg;
  assign sweep_row  = sweep_row_reg;
  assign clr_busy   = clear_busy_reg;
  assign clear_bank = clear_bank_reg;
  assign clear_row  = clear_row_reg;

  // Sweep
  // A request while the sweep runs is dropped. Nothing else can write during
  // the sweep, so the rows already passed stay zero.
  always @(*) begin
    sweep_busy_next = sweep_busy_reg;
    sweep_row_next  = sweep_row_reg;
    if (sweep_busy_reg) begin
      sweep_row_next = sweep_row_reg + 1'b1;
      if (sweep_row_reg == LAST_ROW) sweep_busy_next = 1'b0;
    end else if (sweep_req) begin
      sweep_busy_next = 1'b1;
      sweep_row_next  = {ROW_W{1'b0}};
    end
  end

  // Slot clear
  // The sweep takes over a clear in progress and drops new requests.
  always @(*) begin
    clear_busy_next = clear_busy_reg;
    clear_bank_next = clear_bank_reg;
    clear_row_next  = clear_row_reg;
    clear_left_next = clear_left_reg;
    if (sweep_busy_reg || sweep_req) begin
      clear_busy_next = 1'b0;
    end else if (clr_req) begin
      clear_busy_next = (clr_rows != {LEN_W{1'b0}});
      clear_bank_next = clr_bank;
      clear_row_next  = clr_row;
      clear_left_next = clr_rows;
    end else if (clear_busy_reg) begin
      clear_row_next  = clear_row_reg + 1'b1;
      clear_left_next = clear_left_reg - 1'b1;
      if (clear_left_reg == {{(LEN_W - 1) {1'b0}}, 1'b1}) clear_busy_next = 1'b0;
    end
  end

  // The sweep is pending out of reset, so it starts in the first cycle after
  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy_reg <= 1'b1;
      sweep_row_reg  <= {ROW_W{1'b0}};
      clear_busy_reg <= 1'b0;
      clear_left_reg <= {LEN_W{1'b0}};
    end else begin
      sweep_busy_reg <= sweep_busy_next;
      sweep_row_reg  <= sweep_row_next;
      clear_busy_reg <= clear_busy_next;
      clear_left_reg <= clear_left_next;
    end
  end

  always @(posedge clk) begin
    clear_bank_reg <= clear_bank_next;
    clear_row_reg  <= clear_row_next;
  end

endmodule
