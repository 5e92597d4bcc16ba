// Step engine of lkb_seq
//
// This holds the program counter, the subroutine and loop state and the window
// position, and runs ahead of the datapath. While lkb_seq waits for a commit we walk
// the control steps and present the next descriptor, and at each issue we apply the
// control of the issued step. The state at the issue of the oldest operation in
// flight is saved with parity, so that a rollback can restart from it.

`include "lkb_defs.vh"

module lkb_seq_step (
    input wire clk,
    input wire rst_n,

    // Job
    input wire                     load,
    input wire [ `LKB_JOBOP_W-1:0] jop,
    input wire [ `LKB_KSLOT_W-1:0] kslot,
    input wire [`LKB_IOSLOT_W-1:0] ioslot,
    input wire [  `LKB_BITS_W-1:0] nbits,
    input wire [  `LKB_BITS_W-1:0] pbits,
    input wire [  `LKB_BITS_W-1:0] ebits,
    input wire [  `LKB_BITS_W-1:0] dbits,
    input wire [   `LKB_LEN_W-1:0] s,
    input wire [   `LKB_LEN_W-1:0] sp,
    input wire [             10:0] nwe,
    input wire [             10:0] nwd,
    input wire [              8:0] dn,
    input wire [              8:0] dp,

    // Steps
    input  wire                 prep,
    input  wire                 issue,
    input  wire                 commit,
    input  wire [          1:0] inflight,
    input  wire                 rollback,
    output wire [`LKB_OP_W-1:0] desc,
    output wire                 op_step,
    output wire                 row_wait,
    output wire                 finish,
    output wire                 verify,
    output wire [          6:0] pc,
    output wire                 ck_ok,
    output wire                 reread,

    // Exponent rows
    input  wire                    exp_allow,
    output wire                    exp_busy,
    output wire                    rd_req,
    output wire [  `LKB_ROW_W-1:0] rd_row,
    input  wire                    rd_valid,
    input  wire [`LKB_DWORD_W-1:0] rd_data,

    // Checks of the second copies
    output wire count_bad,
    output wire ucode_bad,
    output wire win_bad,
    output wire frame_bad
);

  // Step codes, shared with lkb_seq_ucode
  localparam [1:0] XN = 2'd0;
  localparam [3:0] LDBL = 4'd1;
  localparam [3:0] LTAB = 4'd2;
  localparam [3:0] LWIN = 4'd3;
  localparam [3:0] CALL = 4'd4;
  localparam [3:0] RET = 4'd5;
  localparam [3:0] RETN = 4'd6;
  localparam [3:0] VERI = 4'd8;
  localparam [3:0] WIN1 = 4'd9;
  localparam [3:0] WIN2 = 4'd10;
  localparam [3:0] EPRE = 4'd11;
  localparam [3:0] TINIT = 4'd12;
  localparam [6:0] TABW = 7'd75;

  // Program entry points
  localparam [6:0] PC_MONTMUL = 7'd0;
  localparam [6:0] PC_MODEXP = 7'd9;
  localparam [6:0] PC_CRT = 7'd17;

  // Window modes, also the kinds of exponent read
  localparam [1:0] WM_EXP = 2'd0;
  localparam [1:0] WM_CRT = 2'd1;
  localparam [1:0] WM_VER = 2'd2;

  localparam BW = `LKB_BITS_W;
  localparam NWW = 11;
  localparam DW = 9;
  localparam CKW = 55;
  localparam FRAME_W = 24;

  reg [6:0] pc_reg;
  reg [6:0] ret_reg;
  reg [1:0] sctx_reg;
  reg [5:0] acc0_reg;
  reg [5:0] acc1_reg;
  reg [DW-1:0] dbl_reg;
  reg [3:0] tab_reg;
  reg [NWW-1:0] win_reg;
  reg [1:0] wmode_reg;
  reg wact_reg;
  reg [6:0] pc_next;
  reg [6:0] ret_next;
  reg [1:0] sctx_next;
  reg [5:0] acc0_next;
  reg [5:0] acc1_next;
  reg [DW-1:0] dbl_next;
  reg [3:0] tab_next;
  reg [NWW-1:0] win_next;
  reg [1:0] wmode_next;
  reg wact_next;

  // Checkpoints at the issue of the oldest and of the second operation in flight
  reg [CKW-1:0] ck0_reg;
  reg ck0_par_reg;
  reg [CKW-1:0] ck1_reg;
  reg ck1_par_reg;
  reg [CKW-1:0] ck0_next;
  reg ck0_par_next;
  reg [CKW-1:0] ck1_next;
  reg ck1_par_next;

  // Strobes to the exponent reader and the second counter copy
  reg exp_start;
  reg [1:0] exp_kind;
  reg [6:0] exp_index;
  reg twin_restore;
  reg twin_issue;
  reg twin_control;

  // Microcode
  wire [3:0] u_op;
  wire [1:0] u_ctx;
  wire [1:0] u_chain;
  wire [6:0] u_a;
  wire [6:0] u_b;
  wire [6:0] u_d;
  wire [2:0] u_la;
  wire [2:0] u_lb;
  wire [2:0] u_ld;
  wire [1:0] u_k;
  wire [3:0] u_ctl;
  wire u_upd;
  wire [6:0] u_jump;

  lkb_seq_ucode u_ucode (
      .pc     (pc_reg),
      .op     (u_op),
      .ctx    (u_ctx),
      .chain  (u_chain),
      .opnd_a (u_a),
      .opnd_b (u_b),
      .opnd_d (u_d),
      .len_a  (u_la),
      .len_b  (u_lb),
      .len_d  (u_ld),
      .pow_k  (u_k),
      .ctl    (u_ctl),
      .acc_upd(u_upd),
      .jump   (u_jump)
  );

  wire [51:0] u_word = {
    u_op, u_ctx, u_chain, u_a, u_b, u_d, u_la, u_lb, u_ld, u_k, u_ctl, u_upd, u_jump
  };

  // Checkpoint pack and unpack
  wire [CKW-1:0] live = {
    pc_reg, ret_reg, sctx_reg, acc0_reg, acc1_reg, dbl_reg, tab_reg, win_reg, wmode_reg, wact_reg
  };
  wire [CKW-1:0] live_next = {
    pc_next,
    ret_next,
    sctx_next,
    acc0_next,
    acc1_next,
    dbl_next,
    tab_next,
    win_next,
    wmode_next,
    wact_next
  };
  wire [6:0] ck_pc = ck0_reg[54:48];
  wire [6:0] ck_ret = ck0_reg[47:41];
  wire [1:0] ck_sctx = ck0_reg[40:39];
  wire [5:0] ck_acc0 = ck0_reg[38:33];
  wire [5:0] ck_acc1 = ck0_reg[32:27];
  wire [DW-1:0] ck_dbl = ck0_reg[26:18];
  wire [3:0] ck_tab = ck0_reg[17:14];
  wire [NWW-1:0] ck_win = ck0_reg[13:3];
  wire [1:0] ck_wmode = ck0_reg[2:1];
  wire ck_wact = ck0_reg[0];

  // Descriptor of this step
  wire [1:0] ctx;
  wire chain;
  wire [3:0] dec_a0;
  wire [3:0] dec_a1;
  wire [3:0] dec_b0;
  wire [3:0] dec_b1;

  lkb_seq_desc u_desc (
      .op        (u_op),
      .ctx_code  (u_ctx),
      .chain_code(u_chain),
      .code_a    (u_a),
      .code_b    (u_b),
      .code_d    (u_d),
      .len_a     (u_la),
      .len_b     (u_lb),
      .len_d     (u_ld),
      .pow_k     (u_k),
      .sctx      (sctx_reg),
      .s         (s),
      .sp        (sp),
      .nbits     (nbits),
      .pbits     (pbits),
      .acc0      (acc0_reg),
      .acc1      (acc1_reg),
      .tab       (tab_reg),
      .dec0      (dec_a0),
      .dec1      (dec_a1),
      .kslot     (kslot),
      .ioslot    (ioslot),
      .ctx       (ctx),
      .chain     (chain),
      .desc      (desc)
  );

  wire [5:0] rcon_id = `LKB_SLOT_RMOD + {3'd0, ctx, 1'b0};
  wire [DW-1:0] dcount = (ctx == XN) ? dn : dp;
  wire [NWW-1:0] nwe_last = nwe - 1'b1;
  wire [NWW-1:0] nwd_last = nwd - 1'b1;
  wire [`LKB_OPND_W-1:0] desc_dst = desc[`LKB_OP_DST];
  wire [5:0] dst_slot = desc_dst[`LKB_OPND_SLOT];

  // The row of e is read once, at the start of RSA_CRT, and first used at the top window of the
  // verification. A rollback from outside a window reads it again, because a flip of it is seen
  // only there, with a checkpoint from before the window loop, and would come back after every
  // rollback otherwise.
  wire e_reread = (jop == `LKB_JOB_RSA_CRT) && !ck_wact;

  // Second copy of the counters and of the microcode
  wire [51:0] twin_word;
  wire [6:0] pc_b;
  wire [DW-1:0] dbl_b;
  wire [3:0] tab_b;
  wire [NWW-1:0] win_b;

  lkb_seq_twin u_twin (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (load),
      .load_pc     (pc_next),
      .restore     (twin_restore),
      .restore_pc  (ck_pc),
      .restore_dbl (ck_dbl),
      .restore_tab (ck_tab),
      .restore_win (ck_win),
      .step_issue  (twin_issue),
      .step_control(twin_control),
      .ret         (ret_reg),
      .sctx        (sctx_reg),
      .dcount      (dcount),
      .nwe         (nwe),
      .nwd         (nwd),
      .word        (twin_word),
      .pc_b        (pc_b),
      .dbl_b       (dbl_b),
      .tab_b       (tab_b),
      .win_b       (win_b)
  );

  // Frame of the running step: return address, subroutine context, working slots and
  // window mode, with a complemented copy. The twin takes the return address and the
  // context from here, so a flip of either moves both counter copies alike and only
  // the frame copy sees it.
  wire [FRAME_W-1:0] frame_live = {ret_reg, sctx_reg, acc0_reg, acc1_reg, wmode_reg, wact_reg};
  wire [FRAME_W-1:0] frame_copy;

  lkb_seq_mirror #(
      .WIDTH      (FRAME_W),
      .RESET_VALUE({7'd0, XN, 6'd0, 6'd8, WM_EXP, 1'b0})
  ) u_frame_mirror (
      .clk  (clk),
      .rst_n(rst_n),
      .write(1'b1),
      .next ({ret_next, sctx_next, acc0_next, acc1_next, wmode_next, wact_next}),
      .copy (frame_copy)
  );

  // Exponent rows
  wire row_we_a;
  wire row_we_b;
  wire [1:0] row_sel;
  wire [`LKB_DWORD_W-1:0] row_data;

  lkb_seq_exp u_exp (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (exp_start),
      .kind     (exp_kind),
      .row_index(exp_index),
      .key_row  ({1'b0, kslot, 9'd0}),
      .allow    (exp_allow),
      .busy     (exp_busy),
      .rd_req   (rd_req),
      .rd_row   (rd_row),
      .rd_valid (rd_valid),
      .rd_data  (rd_data),
      .row_we_a (row_we_a),
      .row_we_b (row_we_b),
      .row_sel  (row_sel),
      .row_data (row_data)
  );

  // Window decode, two decoders from separately read rows and separate counters
  wire [NWW-1:0] nwin = (wmode_reg == WM_CRT) ? nwd : nwe;
  wire [ BW-1:0] wbits = (wmode_reg == WM_CRT) ? dbits : ebits;

  lkb_seq_win u_win_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .row_we  (row_we_a),
      .row_sel (row_sel),
      .row_data(row_data),
      .window  (win_reg),
      .windows (nwin),
      .top_bits(wbits[1:0]),
      .verify  (wmode_reg == WM_VER),
      .digit0  (dec_a0),
      .digit1  (dec_a1)
  );

  lkb_seq_win u_win_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .row_we  (row_we_b),
      .row_sel (row_sel),
      .row_data(row_data),
      .window  (~win_b),
      .windows (nwin),
      .top_bits(wbits[1:0]),
      .verify  (wmode_reg == WM_VER),
      .digit0  (dec_b0),
      .digit1  (dec_b1)
  );

  // Next step state
  always @* begin
    pc_next      = pc_reg;
    ret_next     = ret_reg;
    sctx_next    = sctx_reg;
    acc0_next    = acc0_reg;
    acc1_next    = acc1_reg;
    dbl_next     = dbl_reg;
    tab_next     = tab_reg;
    win_next     = win_reg;
    wmode_next   = wmode_reg;
    wact_next    = wact_reg;
    ck0_next     = ck0_reg;
    ck0_par_next = ck0_par_reg;
    ck1_next     = ck1_reg;
    ck1_par_next = ck1_par_reg;
    exp_start    = 1'b0;
    exp_kind     = wmode_reg;
    exp_index    = win_reg[NWW-1:4];
    twin_restore = 1'b0;
    twin_issue   = 1'b0;
    twin_control = 1'b0;

    // Control steps
    if (prep && (u_op == `LKB_OP_NOP)) begin
      case (u_ctl)
        CALL: begin
          twin_control = 1'b1;
          ret_next     = pc_reg + 1'b1;
          sctx_next    = u_ctx;
          pc_next      = u_jump;
        end
        RET: begin
          twin_control = 1'b1;
          pc_next      = ret_reg;
        end
        EPRE: begin
          twin_control = 1'b1;
          pc_next      = pc_reg + 1'b1;
          exp_start    = 1'b1;
          exp_kind     = WM_VER;
        end
        WIN1: begin
          twin_control = 1'b1;
          pc_next      = pc_reg + 1'b1;
          wact_next    = 1'b1;
          win_next     = nwe_last;
          acc0_next    = rcon_id;
          if (jop == `LKB_JOB_MODEXP) begin
            wmode_next = WM_EXP;
            exp_start  = 1'b1;
            exp_kind   = WM_EXP;
            exp_index  = nwe_last[NWW-1:4];
          end else begin
            wmode_next = WM_VER;
          end
        end
        WIN2: begin
          twin_control = 1'b1;
          pc_next      = pc_reg + 1'b1;
          wact_next    = 1'b1;
          wmode_next   = WM_CRT;
          win_next     = nwd_last;
          acc0_next    = `LKB_SLOT_RMOD + 6'd2;
          acc1_next    = `LKB_SLOT_RMOD + 6'd4;
          exp_start    = 1'b1;
          exp_kind     = WM_CRT;
          exp_index    = nwd_last[NWW-1:4];
        end
        default: begin
        end
      endcase
    end

    // Control of an issued step
    if (issue) begin
      twin_issue = 1'b1;
      pc_next    = pc_reg + 1'b1;
      if (u_upd) begin
        if (chain) acc1_next = dst_slot;
        else acc0_next = dst_slot;
      end
      case (u_ctl)
        LDBL: begin
          if (dbl_reg + 1'b1 != dcount) begin
            pc_next  = pc_reg;
            dbl_next = dbl_reg + 1'b1;
          end else begin
            dbl_next = {DW{1'b0}};
          end
        end
        TINIT: tab_next = 4'd2;
        LTAB: begin
          if (tab_reg != 4'd15) begin
            tab_next = tab_reg + 1'b1;
            pc_next  = u_jump;
          end
        end
        LWIN: begin
          if (win_reg != {NWW{1'b0}}) begin
            win_next = win_reg - 1'b1;
            pc_next  = u_jump;
            // the next row is fetched while the squarings of the next window run
            if ((win_reg[3:0] == 4'd0) && (wmode_reg != WM_VER)) begin
              exp_start = 1'b1;
              exp_index = win_reg[NWW-1:4] - 1'b1;
            end
          end else begin
            wact_next = 1'b0;
          end
        end
        RET:   pc_next = ret_reg;
        RETN:  if (sctx_reg == XN) pc_next = ret_reg;
        default: begin
        end
      endcase
    end

    // Job start
    if (load) begin
      case (jop)
        `LKB_JOB_MONTMUL: pc_next = PC_MONTMUL;
        `LKB_JOB_MODEXP:  pc_next = PC_MODEXP;
        default:          pc_next = PC_CRT;
      endcase
      ret_next   = 7'd0;
      sctx_next  = XN;
      acc0_next  = 6'd0;
      acc1_next  = 6'd8;
      dbl_next   = {DW{1'b0}};
      tab_next   = 4'd0;
      win_next   = {NWW{1'b0}};
      wmode_next = WM_EXP;
      wact_next  = 1'b0;
    end

    // Checkpoints follow the oldest operation in flight. With none left, the state
    // ahead of the datapath is all committed and becomes the restart point.
    if (load) begin
      ck0_next     = live_next;
      ck0_par_next = ^live_next;
    end else if (commit && issue) begin
      ck0_next     = live;
      ck0_par_next = ^live;
    end else if (commit) begin
      if (inflight == 2'd2) begin
        ck0_next     = ck1_reg;
        ck0_par_next = ck1_par_reg;
      end else begin
        ck0_next     = live_next;
        ck0_par_next = ^live_next;
      end
    end else if (issue) begin
      if (inflight == 2'd0) begin
        ck0_next     = live;
        ck0_par_next = ^live;
      end else begin
        ck1_next     = live;
        ck1_par_next = ^live;
      end
    end

    // Rollback. With a window active its rows are read again, and outside one the row of e.
    if (rollback && ck_ok) begin
      pc_next      = ck_pc;
      ret_next     = ck_ret;
      sctx_next    = ck_sctx;
      acc0_next    = ck_acc0;
      acc1_next    = ck_acc1;
      dbl_next     = ck_dbl;
      tab_next     = ck_tab;
      win_next     = ck_win;
      wmode_next   = ck_wmode;
      wact_next    = ck_wact;
      twin_restore = 1'b1;
      exp_start    = ck_wact || e_reread;
      exp_kind     = ck_wact ? ck_wmode : WM_VER;
      exp_index    = ck_win[NWW-1:4];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pc_reg      <= 7'd0;
      ret_reg     <= 7'd0;
      sctx_reg    <= XN;
      acc0_reg    <= 6'd0;
      acc1_reg    <= 6'd8;
      dbl_reg     <= {DW{1'b0}};
      tab_reg     <= 4'd0;
      win_reg     <= {NWW{1'b0}};
      wmode_reg   <= WM_EXP;
      wact_reg    <= 1'b0;
      ck0_reg     <= {CKW{1'b0}};
      ck0_par_reg <= 1'b0;
      ck1_reg     <= {CKW{1'b0}};
      ck1_par_reg <= 1'b0;
    end else begin
      pc_reg      <= pc_next;
      ret_reg     <= ret_next;
      sctx_reg    <= sctx_next;
      acc0_reg    <= acc0_next;
      acc1_reg    <= acc1_next;
      dbl_reg     <= dbl_next;
      tab_reg     <= tab_next;
      win_reg     <= win_next;
      wmode_reg   <= wmode_next;
      wact_reg    <= wact_next;
      ck0_reg     <= ck0_next;
      ck0_par_reg <= ck0_par_next;
      ck1_reg     <= ck1_next;
      ck1_par_reg <= ck1_par_next;
    end
  end

  assign op_step = (u_op != `LKB_OP_NOP);
  assign row_wait = (u_b == TABW) && exp_busy;
  assign finish = (u_op == `LKB_OP_NOP) && !((u_ctl == CALL) || (u_ctl == RET) ||
      (u_ctl == EPRE) || (u_ctl == WIN1) || (u_ctl == WIN2));
  assign verify = (u_ctl == VERI);
  assign pc = pc_reg;
  assign ck_ok = (^ck0_reg) == ck0_par_reg;
  assign reread = ck_wact || e_reread;

  assign count_bad = (pc_reg != ~pc_b) || (dbl_reg != ~dbl_b) || (tab_reg != ~tab_b) ||
      (win_reg != ~win_b);
  assign ucode_bad = (u_word != twin_word);
  assign frame_bad = (frame_live != frame_copy);
  assign win_bad = wact_reg && !exp_busy &&
      ((dec_a0 != dec_b0) || ((wmode_reg == WM_CRT) && (dec_a1 != dec_b1)));

  wire unused_bits = &{1'b0, wbits[BW-1:2], desc_dst[`LKB_OPND_W-1:`LKB_SLOT_W]};

endmodule
