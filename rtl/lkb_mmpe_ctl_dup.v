// Complemented copy of the PE pass counters, compared with the main counters every cycle
//
// The copy counts down in complemented form from its own start and stop conditions, so a flip in
// either counter, or in its increment or stop logic, makes the two disagree. It sits in a module of
// its own, kept as a hierarchy by synthesis, so that the compare is not folded away.

`include "lkb_defs.vh"

module lkb_mmpe_ctl_dup (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                  normal_start,
    input wire                  fix_start,
    input wire [`LKB_LEN_W-1:0] words,

    // Main counters
    input wire                  acc_on,
    input wire [`LKB_LEN_W-1:0] acc_j,
    input wire                  fix_on,
    input wire [`LKB_LEN_W-1:0] fix_f,

    output wire error
);

  localparam LW = `LKB_LEN_W;

  // Complement of the fix pass step 1 and of the step of the last fix word (words + 6)
  localparam [LW-1:0] F_START_INV = ~8'd1;
  localparam [LW-1:0] F_LAST_OFFSET = 8'd6;

  reg acc_off_reg;
  reg [LW-1:0] acc_j_inv_reg;
  reg fix_off_reg;
  reg [LW-1:0] fix_f_inv_reg;
  reg error_reg;

  wire acc_stop = acc_j_inv_reg == ~(words - 8'd1);
  wire fix_stop = fix_f_inv_reg == ~(words + F_LAST_OFFSET);

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_off_reg   <= 1'b1;
      acc_j_inv_reg <= {LW{1'b1}};
      fix_off_reg   <= 1'b1;
      fix_f_inv_reg <= {LW{1'b1}};
    end else begin
      if (normal_start) begin
        acc_off_reg   <= 1'b0;
        acc_j_inv_reg <= {LW{1'b1}};
      end else if (!acc_off_reg) begin
        acc_off_reg   <= acc_stop;
        acc_j_inv_reg <= acc_j_inv_reg - 8'd1;
      end

      if (fix_start) begin
        fix_off_reg   <= 1'b0;
        fix_f_inv_reg <= F_START_INV;
      end else if (!fix_off_reg) begin
        fix_off_reg   <= fix_stop;
        fix_f_inv_reg <= fix_f_inv_reg - 8'd1;
      end

      if (flush) begin
        acc_off_reg <= 1'b1;
        fix_off_reg <= 1'b1;
      end
    end
  end

  // Compare
  //
  // The counter values are compared only while a pass runs. An idle counter is reloaded by the
  // next start, so a flip in it is harmless, and comparing it would raise an alarm on every
  // operation until this PE happened to start that kind of pass again.
  wire acc_mismatch = (acc_on || !acc_off_reg) && (acc_j != ~acc_j_inv_reg);
  wire fix_mismatch = (fix_on || !fix_off_reg) && (fix_f != ~fix_f_inv_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) error_reg <= 1'b0;
    else
      error_reg <= (acc_on == acc_off_reg) || (fix_on == fix_off_reg) || acc_mismatch ||
          fix_mismatch;
  end

  assign error = error_reg;

endmodule
