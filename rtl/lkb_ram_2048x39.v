// Wrapper of one fakeram7_2048x39 macro

`include "lkb_defs.vh"

module lkb_ram_2048x39 (
    input  wire                   clk,
    input  wire                   ce,
    input  wire                   we,
    input  wire [ `LKB_ROW_W-1:0] addr,
    input  wire [`LKB_CODE_W-1:0] wdata,
    output wire [`LKB_CODE_W-1:0] rdata
);

  fakeram7_2048x39 u_macro (
      .rd_out (rdata),
      .addr_in(addr),
      .we_in  (we),
      .wd_in  (wdata),
      .clk    (clk),
      .ce_in  (ce)
  );

endmodule
