// Registered copy of the retirement mask next to one of its consumers
//
// lkb_fmgr holds the mask, and every consumer takes it from a copy of its own that is reloaded
// every cycle, so the wire across the chip ends at a flop. We load a complemented twin from the
// same wire, and a copy that disagrees with its twin raises error one cycle later. The module is
// kept in synthesis so that the twin is neither merged with the copy nor folded into the compare.

`include "lkb_defs.vh"

module lkb_mask_copy #(
    parameter NUM_PE = `LKB_NUM_PE
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [NUM_PE-1:0] mask_in,
    output wire [NUM_PE-1:0] mask,
    output wire              error
);

  reg [NUM_PE-1:0] copy_reg;
  reg [NUM_PE-1:0] twin_inv_reg;
  reg              error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_reg     <= {NUM_PE{1'b0}};
      twin_inv_reg <= {NUM_PE{1'b1}};
      error_reg    <= 1'b0;
    end else begin
      copy_reg     <= mask_in;
      twin_inv_reg <= ~mask_in;
      error_reg    <= (copy_reg ^ twin_inv_reg) != {NUM_PE{1'b1}};
    end
  end

  assign mask  = copy_reg;
  assign error = error_reg;

endmodule
