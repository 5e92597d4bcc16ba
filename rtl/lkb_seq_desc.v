// Operation descriptor of one lkb_seq step: slot map, lengths and operands

`include "lkb_defs.vh"

module lkb_seq_desc (
    input  wire [              3:0] op,
    input  wire [              1:0] ctx_code,
    input  wire [              1:0] chain_code,
    input  wire [              6:0] code_a,
    input  wire [              6:0] code_b,
    input  wire [              6:0] code_d,
    input  wire [              2:0] len_a,
    input  wire [              2:0] len_b,
    input  wire [              2:0] len_d,
    input  wire [              1:0] pow_k,
    input  wire [              1:0] sctx,
    input  wire [   `LKB_LEN_W-1:0] s,
    input  wire [   `LKB_LEN_W-1:0] sp,
    input  wire [  `LKB_BITS_W-1:0] nbits,
    input  wire [  `LKB_BITS_W-1:0] pbits,
    input  wire [              5:0] acc0,
    input  wire [              5:0] acc1,
    input  wire [              3:0] tab,
    input  wire [              3:0] dec0,
    input  wire [              3:0] dec1,
    input  wire [ `LKB_KSLOT_W-1:0] kslot,
    input  wire [`LKB_IOSLOT_W-1:0] ioslot,
    output wire [              1:0] ctx,
    output wire                     chain,
    output wire [    `LKB_OP_W-1:0] desc
);

  // Codes shared with lkb_seq_ucode
  localparam [1:0] XN = 2'd0;
  localparam [1:0] XP = 2'd1;
  localparam [1:0] XQ = 2'd2;
  localparam [1:0] XS = 2'd3;
  localparam [1:0] HS = 2'd2;

  localparam [6:0] HBMOD = 7'd64;
  localparam [6:0] HBA = 7'd65;
  localparam [6:0] HBB = 7'd66;
  localparam [6:0] HBOUT = 7'd67;
  localparam [6:0] HBQINV = 7'd68;
  localparam [6:0] HBQ = 7'd69;
  localparam [6:0] ACC = 7'd70;
  localparam [6:0] NXT = 7'd71;
  localparam [6:0] NXTX = 7'd73;
  localparam [6:0] TABI = 7'd74;
  localparam [6:0] TABW = 7'd75;
  localparam [6:0] RCON = 7'd76;
  localparam [6:0] K1 = 7'd77;
  localparam [6:0] ONE = 7'd78;
  localparam [6:0] MDN = 7'd79;
  localparam [6:0] MDNT = 7'd80;
  localparam [6:0] MDNP = 7'd81;
  localparam [6:0] TMP0 = 7'd82;
  localparam [6:0] TMP1 = 7'd83;
  localparam [6:0] TMP2 = 7'd84;
  localparam [6:0] KL = 7'd85;
  localparam [6:0] BASE = 7'd86;

  localparam [2:0] LSC = 3'd0;
  localparam [2:0] LSC1 = 3'd1;
  localparam [2:0] LS = 3'd2;
  localparam [2:0] LS1 = 3'd3;
  localparam [2:0] LTWO = 3'd4;
  localparam [2:0] LSC2 = 3'd5;

  localparam [1:0] KBM1 = 2'd0;
  localparam [1:0] K32 = 2'd2;
  localparam [1:0] KDIFF = 2'd3;

  // TB layout: chain 0 table at 130-word stride, chain 1 table at 66, then R and K1
  localparam [`LKB_ADDR_W-1:0] TB_TAB1 = 12'd2080;
  localparam [`LKB_ADDR_W-1:0] TB_RN = 12'd3136;
  localparam [`LKB_ADDR_W-1:0] TB_K1N = 12'd3266;
  localparam [`LKB_ADDR_W-1:0] TB_RP = 12'd3396;
  localparam [`LKB_ADDR_W-1:0] TB_K1P = 12'd3462;
  localparam [`LKB_ADDR_W-1:0] TB_RQ = 12'd3528;
  localparam [`LKB_ADDR_W-1:0] TB_K1Q = 12'd3594;

  localparam LW = `LKB_LEN_W;
  localparam OW = `LKB_OPND_W;

  assign ctx   = (ctx_code == XS) ? sctx : ctx_code;
  assign chain = (chain_code == HS) ? (sctx == XQ) : chain_code[0];

  wire [LW-1:0] sc = (ctx == XN) ? s : sp;
  wire [`LKB_BITS_W-1:0] bc = (ctx == XN) ? nbits : pbits;
  wire [`LKB_BITS_W-1:0] bc_m1 = bc - 1'b1;
  wire [LW-1:0] len_diff = s - sp;
  wire [3:0] dec = chain ? dec1 : dec0;

  // HB bases
  wire [`LKB_ADDR_W-1:0] key_base = {1'b0, kslot, 10'd0};
  wire [`LKB_ADDR_W-1:0] io_base = `LKB_HB_IO_BASE + {1'b0, ioslot, 9'd0};
  wire [`LKB_ADDR_W-1:0] hb_mod = key_base +
      ((ctx == XP) ? `LKB_KEY_OFF_P : (ctx == XQ) ? `LKB_KEY_OFF_Q : `LKB_KEY_OFF_N);

  // Slot map
  function [OW-1:0] slot_opnd;
    input [5:0] id;
    reg [3:0] entry;
    begin
      entry = id[3:0];
      if (id < 6'd16) begin
        slot_opnd = {1'b0, id[3:2], id[1:0], 10'd0, id};
      end else if (id < 6'd32) begin
        slot_opnd = {`LKB_BANK_TB, {1'b0, entry, 7'd0} + {7'd0, entry, 1'b0}, id};
      end else if (id < 6'd48) begin
        slot_opnd = {`LKB_BANK_TB, TB_TAB1 + {2'd0, entry, 6'd0} + {7'd0, entry, 1'b0}, id};
      end else begin
        case (id)
          6'd48:   slot_opnd = {`LKB_BANK_MD, 12'd0, id};
          6'd49:   slot_opnd = {`LKB_BANK_MD, 12'd256, id};
          6'd50:   slot_opnd = {`LKB_BANK_MD, 12'd512, id};
          6'd51:   slot_opnd = {`LKB_BANK_MD, 12'd1024, id};
          6'd52:   slot_opnd = {`LKB_BANK_MD, 12'd1280, id};
          6'd53:   slot_opnd = {`LKB_BANK_MD, 12'd1536, id};
          6'd54:   slot_opnd = {`LKB_BANK_MD, 12'd2048, id};
          6'd55:   slot_opnd = {`LKB_BANK_MD, 12'd2304, id};
          6'd56:   slot_opnd = {`LKB_BANK_MD, 12'd2560, id};
          6'd57:   slot_opnd = {`LKB_BANK_TB, TB_RN, id};
          6'd58:   slot_opnd = {`LKB_BANK_TB, TB_K1N, id};
          6'd59:   slot_opnd = {`LKB_BANK_TB, TB_RP, id};
          6'd60:   slot_opnd = {`LKB_BANK_TB, TB_K1P, id};
          6'd61:   slot_opnd = {`LKB_BANK_TB, TB_RQ, id};
          6'd62:   slot_opnd = {`LKB_BANK_TB, TB_K1Q, id};
          default: slot_opnd = {`LKB_BANK_HB, 12'd0, id};
        endcase
      end
    end
  endfunction

  // Other slot of a chain's ping-pong pair
  function [5:0] partner;
    input [5:0] acc;
    input ch;
    begin
      if (acc == {2'd0, ch, 3'd0}) partner = {2'd0, ch, 3'd4};
      else partner = {2'd0, ch, 3'd0};
    end
  endfunction

  // The R^2 slot of a context holds R^2/2^32 mod N, which brings an s-word value
  // into the Montgomery domain with one MM. Entry 0 of a window table is read from
  // the R slot, so the table's own entry 0 slot holds the constant 1 instead.
  wire [5:0] acc_own = chain ? acc1 : acc0;
  wire [5:0] acc_oth = chain ? acc0 : acc1;

  // Every signal the functions read comes in as an argument, so a continuous assignment that
  // calls them is re-evaluated whenever one of those signals changes
  function [OW-1:0] resolve;
    input [6:0] code;
    input sel_chain;
    input [1:0] sel_ctx;
    input [3:0] tab_entry;
    input [3:0] dec_entry;
    input [5:0] acc_mine;
    input [5:0] acc_other;
    input [`LKB_ADDR_W-1:0] key_addr;
    input [`LKB_ADDR_W-1:0] io_addr;
    input [`LKB_ADDR_W-1:0] mod_addr;
    reg [5:0] tab_first;
    reg [5:0] rcon_slot;
    reg [5:0] mod_slot;
    begin
      tab_first = sel_chain ? `LKB_SLOT_TAB1 : `LKB_SLOT_TAB0;
      rcon_slot = `LKB_SLOT_RMOD + {3'd0, sel_ctx, 1'b0};
      mod_slot  = `LKB_SLOT_MOD + {3'd0, sel_ctx, 1'b0} + {4'd0, sel_ctx};
      case (code)
        HBMOD: resolve = {`LKB_BANK_HB, mod_addr, `LKB_SLOT_HB};
        HBA: resolve = {`LKB_BANK_HB, io_addr + `LKB_IO_OFF_A, `LKB_SLOT_HB};
        HBB: resolve = {`LKB_BANK_HB, io_addr + `LKB_IO_OFF_B, `LKB_SLOT_HB};
        HBOUT: resolve = {`LKB_BANK_HB, io_addr + `LKB_IO_OFF_OUT, `LKB_SLOT_HB};
        HBQINV: resolve = {`LKB_BANK_HB, key_addr + `LKB_KEY_OFF_QINV, `LKB_SLOT_HB};
        HBQ: resolve = {`LKB_BANK_HB, key_addr + `LKB_KEY_OFF_Q, `LKB_SLOT_HB};
        ACC: resolve = slot_opnd(acc_mine);
        NXT: resolve = slot_opnd(partner(acc_mine, sel_chain));
        NXTX: resolve = slot_opnd(partner(acc_other, !sel_chain));
        TABI: resolve = slot_opnd(tab_first + {2'd0, tab_entry});
        TABW: resolve = slot_opnd((dec_entry == 4'd0) ? rcon_slot : tab_first + {2'd0, dec_entry});
        RCON: resolve = slot_opnd(rcon_slot);
        K1: resolve = slot_opnd(rcon_slot + 6'd1);
        ONE: resolve = slot_opnd(tab_first);
        MDN: resolve = slot_opnd(mod_slot);
        MDNT: resolve = slot_opnd(mod_slot + 6'd1);
        MDNP: resolve = slot_opnd(mod_slot + 6'd2);
        TMP0: resolve = slot_opnd(sel_chain ? 6'd1 : 6'd9);
        TMP1: resolve = slot_opnd(sel_chain ? 6'd2 : 6'd10);
        TMP2: resolve = slot_opnd(sel_chain ? 6'd5 : 6'd13);
        KL: resolve = slot_opnd((sel_ctx == XQ) ? 6'd11 : 6'd3);
        BASE: resolve = slot_opnd({2'd0, sel_chain, 3'd0});
        default: begin
          if (code < 7'd63) resolve = slot_opnd(code[5:0]);
          else resolve = {OW{1'b0}};
        end
      endcase
    end
  endfunction

  function [LW-1:0] length;
    input [2:0] code;
    input [LW-1:0] words_ctx;
    input [LW-1:0] words_n;
    begin
      case (code)
        LSC:     length = words_ctx;
        LSC1:    length = words_ctx + 1'b1;
        LS:      length = words_n;
        LS1:     length = words_n + 1'b1;
        LTWO:    length = 8'd2;
        LSC2:    length = {words_ctx[LW-2:0], 1'b0};
        default: length = 8'd0;
      endcase
    end
  endfunction

  // POW2 takes its exponent from the address field of operand B
  reg [`LKB_ADDR_W-1:0] pow_exp;
  always @* begin
    case (pow_k)
      KBM1:    pow_exp = bc_m1[`LKB_ADDR_W-1:0];
      K32:     pow_exp = 12'd32;
      KDIFF:   pow_exp = {len_diff[6:0], 5'd0};
      default: pow_exp = 12'd0;
    endcase
  end

  wire [OW-1:0] opnd_a = resolve(
      code_a, chain, ctx, tab, dec, acc_own, acc_oth, key_base, io_base, hb_mod
  );
  wire [OW-1:0] opnd_b = (op == `LKB_OP_POW2) ? {`LKB_BANK_W0, pow_exp, 6'd0} : resolve(
      code_b, chain, ctx, tab, dec, acc_own, acc_oth, key_base, io_base, hb_mod
  );
  wire [OW-1:0] opnd_d = resolve(
      code_d, chain, ctx, tab, dec, acc_own, acc_oth, key_base, io_base, hb_mod
  );

  assign desc = {
    opnd_d,
    opnd_b,
    opnd_a,
    length(len_d, sc, s),
    sc,
    length(len_b, sc, s),
    length(len_a, sc, s),
    ctx,
    chain,
    op
  };

  // Lengths are validated against the descriptor, so these high bits carry nothing
  wire unused_bits = &{1'b0, bc_m1[`LKB_BITS_W-1:`LKB_ADDR_W], len_diff[LW-1]};

endmodule
