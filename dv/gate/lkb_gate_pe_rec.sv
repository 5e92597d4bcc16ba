// Port trace of PE 1 of the datapath testbench, replayed on the PE netlist by make gate

`include "lkb_defs.vh"
`include "lkb_gate_pe_ports.vh"

module lkb_gate_pe_rec (
    input logic clk
);
  int fd = 0;

  initial begin
    string path;
    if ($value$plusargs("GATE_PE=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot write the PE vectors %s", path);
      $fdisplay(fd, "# lkb_mmpe ports, %0d input and %0d output bits a row", `LKB_GATE_PE_IN_W,
                `LKB_GATE_PE_OUT_W);
    end
  end

  // Sampled at the edge, so a row holds what the PE sees and drives in the cycle before it
  always @(posedge clk) begin
    if (fd != 0)
      $fwrite(
          fd,
          "%h %h\n",
          `LKB_GATE_PE_IN(lkb_dp_tb.u_mmarray.g_pe[1].u_pe),
          `LKB_GATE_PE_OUT(lkb_dp_tb.u_mmarray.g_pe[1].u_pe)
      );
  end

  final if (fd != 0) $fclose(fd);
endmodule

bind lkb_dp_tb lkb_gate_pe_rec u_gate_pe_rec (.clk(clk));
