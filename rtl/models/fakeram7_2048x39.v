// Simulation model of the ASAP7 fakeram7_2048x39 macro

module fakeram7_2048x39 (
    output reg  [38:0] rd_out,
    input  wire [10:0] addr_in,
    input  wire        we_in,
    input  wire [38:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  localparam BITS = 39;
  localparam DEPTH = 2048;

  // Test backdoor tasks write the array outside the clocked process, and they
  // use blocking writes so that two flips of one word in a cycle both land
  /* verilator lint_off MULTIDRIVEN */
  reg [BITS-1:0] mem[0:DEPTH-1];
  /* verilator lint_on MULTIDRIVEN */

  function [BITS-1:0] noise;
    input [BITS-1:0] seed;
    reg [63:0] bits;
    begin
      bits  = {$random, $random};
      noise = bits[BITS-1:0] ^ {14'd0, bits[63:BITS]} ^ seed;
    end
  endfunction

  // The output is scrambled on writes and idle cycles, because the macro
  // gives no guarantee there and the design must not rely on it.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= noise(0);
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= noise(0);
    end
  end

  // Backdoor for tests
  function [BITS-1:0] peek;
    input [10:0] row;
    begin
      peek = mem[row];
    end
  endfunction

  task poke;
    input [10:0] row;
    input [BITS-1:0] value;
    begin
      mem[row] = value;
    end
  endtask

  task flip_bit;
    input [10:0] row;
    input [5:0] position;
    begin
      mem[row][position] = ~mem[row][position];
    end
  endtask

endmodule
