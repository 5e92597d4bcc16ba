// Job programs of lkb_seq, one operation template per address

`include "lkb_defs.vh"

module lkb_seq_ucode (
    input  wire [6:0] pc,
    output wire [3:0] op,
    output wire [1:0] ctx,
    output wire [1:0] chain,
    output wire [6:0] opnd_a,
    output wire [6:0] opnd_b,
    output wire [6:0] opnd_d,
    output wire [2:0] len_a,
    output wire [2:0] len_b,
    output wire [2:0] len_d,
    output wire [1:0] pow_k,
    output wire [3:0] ctl,
    output wire       acc_upd,
    output wire [6:0] jump
);

  // Code values are shared with lkb_seq and must match there
  localparam [3:0] NOP = `LKB_OP_NOP;
  localparam [3:0] MM = `LKB_OP_MM;
  localparam [3:0] PROD = `LKB_OP_PROD;
  localparam [3:0] PRODNT = `LKB_OP_PRODNT;
  localparam [3:0] ADD = `LKB_OP_ADD;
  localparam [3:0] CMP = `LKB_OP_CMP;
  localparam [3:0] DBL = `LKB_OP_DBL;
  localparam [3:0] CANON = `LKB_OP_CANON;
  localparam [3:0] COPY = `LKB_OP_COPY;
  localparam [3:0] NINV = `LKB_OP_NINV;
  localparam [3:0] MSUB = `LKB_OP_MSUB;
  localparam [3:0] NORM = `LKB_OP_NORM;
  localparam [3:0] POW2 = `LKB_OP_POW2;

  // Contexts and chains
  localparam [1:0] XN = 2'd0;
  localparam [1:0] XP = 2'd1;
  localparam [1:0] XQ = 2'd2;
  localparam [1:0] XS = 2'd3;
  localparam [1:0] H0 = 2'd0;
  localparam [1:0] H1 = 2'd1;
  localparam [1:0] HS = 2'd2;

  // Operands (0 to 62 name a fixed slot)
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
  localparam [6:0] NONE = 7'd127;

  // Lengths
  localparam [2:0] LSC = 3'd0;
  localparam [2:0] LSC1 = 3'd1;
  localparam [2:0] LS = 3'd2;
  localparam [2:0] LS1 = 3'd3;
  localparam [2:0] LTWO = 3'd4;
  localparam [2:0] LSC2 = 3'd5;
  localparam [2:0] LNO = 3'd7;

  // POW2 exponents
  localparam [1:0] KBM1 = 2'd0;
  localparam [1:0] KZERO = 2'd1;
  localparam [1:0] K32 = 2'd2;
  localparam [1:0] KDIFF = 2'd3;

  // Control after the step
  localparam [3:0] NEXT = 4'd0;
  localparam [3:0] LDBL = 4'd1;
  localparam [3:0] LTAB = 4'd2;
  localparam [3:0] LWIN = 4'd3;
  localparam [3:0] CALL = 4'd4;
  localparam [3:0] RET = 4'd5;
  localparam [3:0] RETN = 4'd6;
  localparam [3:0] FIN = 4'd7;
  localparam [3:0] VERI = 4'd8;
  localparam [3:0] WIN1 = 4'd9;
  localparam [3:0] WIN2 = 4'd10;
  localparam [3:0] EPRE = 4'd11;
  localparam [3:0] TINIT = 4'd12;

  // Subroutine entry points
  localparam [6:0] SUB_SETUP = 7'd81;
  localparam [6:0] SUB_TAB = 7'd100;
  localparam [6:0] SUB_WIN = 7'd104;
  localparam [6:0] SUB_REL = 7'd111;

  localparam W = 52;
  localparam [6:0] J0 = 7'd0;

  reg [W-1:0] word;

  always @* begin
    case (pc)
      // MONTMUL
      7'd0: word = {COPY, XN, H0, HBMOD, NONE, MDN, LSC, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd1: word = {NINV, XN, H0, HBMOD, NONE, MDNP, LSC, LNO, LTWO, KZERO, NEXT, 1'b0, J0};
      7'd2: word = {PRODNT, XN, H0, MDNP, MDN, 7'd10, LTWO, LSC, LSC, KZERO, NEXT, 1'b0, J0};
      7'd3: word = {COPY, XN, H0, 7'd10, NONE, MDNT, LSC, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd4: word = {COPY, XN, H0, HBA, NONE, 7'd0, LSC, LNO, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd5: word = {COPY, XN, H0, HBB, NONE, 7'd4, LSC, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd6: word = {MM, XN, H0, 7'd0, 7'd4, 7'd8, LSC1, LSC, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd7: word = {CANON, XN, H0, 7'd8, NONE, 7'd12, LSC1, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd8: word = {NOP, XN, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, CALL, 1'b0, SUB_REL};

      // MODEXP
      7'd9:  word = {NOP, XN, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, CALL, 1'b0, SUB_SETUP};
      7'd10: word = {POW2, XN, H0, NONE, NONE, ONE, LNO, LNO, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd11: word = {MM, XN, H0, HBA, K1, 7'd0, LSC, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd12: word = {NOP, XN, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, CALL, 1'b0, SUB_TAB};
      7'd13: word = {NOP, XN, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, CALL, 1'b0, SUB_WIN};
      7'd14: word = {MM, XN, H0, ONE, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd15: word = {CANON, XN, H0, ACC, NONE, 7'd12, LSC1, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd16: word = {NOP, XN, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, CALL, 1'b0, SUB_REL};

      // RSA_CRT: setup of p, q and N, m mod N, m into both domains
      7'd17: word = {NOP, XN, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, EPRE, 1'b0, J0};
      7'd18: word = {NOP, XP, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, CALL, 1'b0, SUB_SETUP};
      7'd19: word = {NOP, XQ, H1, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, CALL, 1'b0, SUB_SETUP};

      // RSA_CRT: N' and N tilde of N, then R^2/2^32 mod N from the prime constants. The
      // two MM pairs give 2^(64s+160) mod p and mod q, and Garner joins them.
      7'd20: word = {COPY, XN, H0, HBMOD, NONE, MDN, LSC, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd21: word = {NINV, XN, H0, HBMOD, NONE, MDNP, LSC, LNO, LTWO, KZERO, NEXT, 1'b0, J0};
      7'd22: word = {PRODNT, XN, H0, MDNP, MDN, 7'd10, LTWO, LSC, LSC, KZERO, NEXT, 1'b0, J0};
      7'd23: word = {COPY, XN, H0, 7'd10, NONE, MDNT, LSC, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd24: word = {POW2, XP, H0, NONE, NONE, 7'd16, LNO, LNO, LSC1, K32, NEXT, 1'b0, J0};
      7'd25: word = {MM, XP, H0, KL, KL, 7'd5, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd26: word = {MM, XQ, H1, KL, KL, 7'd13, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd27: word = {MM, XP, H0, 7'd16, 7'd5, 7'd2, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd28: word = {MM, XQ, H1, 7'd16, 7'd13, 7'd10, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd29: word = {CANON, XP, H0, 7'd2, NONE, 7'd6, LSC1, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd30: word = {CANON, XQ, H1, 7'd10, NONE, 7'd12, LSC1, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd31: word = {CANON, XP, H1, 7'd12, NONE, 7'd1, LSC, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd32: word = {MSUB, XP, H0, 7'd6, 7'd1, 7'd9, LSC, LSC, LSC, KZERO, NEXT, 1'b0, J0};
      7'd33: word = {MM, XP, H0, HBQINV, K1, 7'd14, LSC, LSC1, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd34: word = {MM, XP, H0, 7'd14, 7'd9, 7'd7, LSC1, LSC, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd35: word = {CANON, XP, H0, 7'd7, NONE, 7'd0, LSC1, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd36: word = {PROD, XP, H0, HBQ, 7'd0, 7'd13, LSC, LSC, LSC2, KZERO, NEXT, 1'b0, J0};
      7'd37: word = {ADD, XP, H1, 7'd12, 7'd13, 7'd4, LSC, LSC2, LS1, KZERO, NEXT, 1'b0, J0};
      7'd38: word = {POW2, XN, H0, NONE, NONE, 7'd9, LNO, LNO, LSC1, K32, NEXT, 1'b0, J0};
      7'd39: word = {MM, XN, H0, 7'd9, 7'd4, RCON, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd40: word = {COPY, XN, H0, 7'd4, NONE, K1, LSC1, LNO, LSC1, KZERO, NEXT, 1'b0, J0};

      7'd41: word = {CANON, XN, H0, HBA, NONE, 7'd15, LSC, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd42: word = {MM, XP, H0, HBA, 7'd3, 7'd4, LS, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd43: word = {MM, XQ, H1, HBA, 7'd11, 7'd12, LS, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd44: word = {POW2, XP, H0, NONE, NONE, ONE, LNO, LNO, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd45: word = {POW2, XQ, H1, NONE, NONE, ONE, LNO, LNO, LSC1, KZERO, NEXT, 1'b0, J0};

      // RSA_CRT: both window tables
      7'd46: word = {COPY, XP, H0, ACC, NONE, 7'd17, LSC1, LNO, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd47: word = {COPY, XQ, H1, ACC, NONE, 7'd33, LSC1, LNO, LSC1, KZERO, TINIT, 1'b0, J0};
      7'd48: word = {MM, XP, H0, ACC, 7'd17, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd49: word = {MM, XQ, H1, ACC, 7'd33, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd50: word = {COPY, XP, H0, ACC, NONE, TABI, LSC1, LNO, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd51: word = {COPY, XQ, H1, ACC, NONE, TABI, LSC1, LNO, LSC1, KZERO, LTAB, 1'b0, 7'd48};

      // RSA_CRT: both exponentiations in lockstep
      7'd52: word = {NOP, XP, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, WIN2, 1'b0, J0};
      7'd53: word = {MM, XP, H0, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd54: word = {MM, XQ, H1, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd55: word = {MM, XP, H0, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd56: word = {MM, XQ, H1, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd57: word = {MM, XP, H0, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd58: word = {MM, XQ, H1, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd59: word = {MM, XP, H0, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd60: word = {MM, XQ, H1, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd61: word = {MM, XP, H0, ACC, TABW, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd62: word = {MM, XQ, H1, ACC, TABW, NXT, LSC1, LSC1, LSC1, KZERO, LWIN, 1'b1, 7'd53};

      // RSA_CRT: back to plain values, Garner, S into the output slot
      7'd63: word = {MM, XP, H0, ONE, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd64: word = {MM, XQ, H1, ONE, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd65: word = {CANON, XP, H0, ACC, NONE, NXT, LSC1, LNO, LSC, KZERO, NEXT, 1'b1, J0};
      7'd66: word = {CANON, XQ, H1, ACC, NONE, NXT, LSC1, LNO, LSC, KZERO, NEXT, 1'b1, J0};
      7'd67: word = {CANON, XP, H1, ACC, NONE, NXT, LSC, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd68: word = {MSUB, XP, H0, ACC, NXTX, NXT, LSC, LSC, LSC, KZERO, NEXT, 1'b0, J0};
      7'd69: word = {MM, XP, H0, 7'd14, NXT, 7'd10, LSC1, LSC, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd70: word = {CANON, XP, H0, 7'd10, NONE, 7'd7, LSC1, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd71: word = {PROD, XP, H0, HBQ, 7'd7, 7'd13, LSC, LSC, LSC2, KZERO, NEXT, 1'b0, J0};
      7'd72: word = {ADD, XP, H1, ACC, 7'd13, HBOUT, LSC, LSC2, LS, KZERO, NEXT, 1'b0, J0};

      // RSA_CRT: verification from the output slot
      7'd73: word = {MM, XN, H0, HBOUT, K1, 7'd0, LSC, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd74: word = {NOP, XN, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, CALL, 1'b0, SUB_TAB};
      7'd75: word = {POW2, XN, H0, NONE, NONE, ONE, LNO, LNO, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd76: word = {NOP, XN, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, CALL, 1'b0, SUB_WIN};
      7'd77: word = {MM, XN, H0, ONE, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd78: word = {CANON, XN, H0, ACC, NONE, NXT, LSC1, LNO, LSC, KZERO, NEXT, 1'b1, J0};
      7'd79: word = {CMP, XN, H0, ACC, 7'd15, ACC, LSC, LSC, LSC, KZERO, VERI, 1'b0, J0};
      7'd80: word = {NOP, XN, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, FIN, 1'b0, J0};

      // Setup of one context: N', N tilde, then K1 = R^2/2^32 and R
      7'd81: word = {COPY, XS, HS, HBMOD, NONE, MDN, LSC, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd82: word = {NINV, XS, HS, HBMOD, NONE, MDNP, LSC, LNO, LTWO, KZERO, NEXT, 1'b0, J0};
      7'd83: word = {PRODNT, XS, HS, MDNP, MDN, TMP1, LTWO, LSC, LSC, KZERO, NEXT, 1'b0, J0};
      7'd84: word = {COPY, XS, HS, TMP1, NONE, MDNT, LSC, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd85: word = {POW2, XS, HS, NONE, NONE, BASE, LNO, LNO, LSC1, KBM1, NEXT, 1'b1, J0};
      7'd86: word = {DBL, XS, HS, ACC, NONE, NXT, LSC1, LNO, LSC1, KZERO, LDBL, 1'b1, J0};
      7'd87: word = {NORM, XS, HS, ACC, NONE, NXT, LSC1, LNO, LSC, KZERO, NEXT, 1'b1, J0};
      7'd88: word = {MM, XS, HS, ACC, ACC, NXT, LSC, LSC, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd89: word = {MM, XS, HS, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd90: word = {MM, XS, HS, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd91: word = {MM, XS, HS, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd92: word = {MM, XS, HS, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd93: word = {COPY, XS, HS, ACC, NONE, K1, LSC1, LNO, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd94: word = {POW2, XS, HS, NONE, NONE, TMP0, LNO, LNO, LSC1, K32, NEXT, 1'b0, J0};
      7'd95: word = {MM, XS, HS, TMP0, ACC, RCON, LSC1, LSC1, LSC1, KZERO, RETN, 1'b0, J0};

      // Setup of a prime only: the long-A constant for m
      7'd96: word = {CANON, XS, HS, ACC, NONE, TMP1, LSC1, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd97: word = {MM, XS, HS, TMP1, ACC, TMP2, LSC, LSC1, LSC1, KZERO, NEXT, 1'b0, J0};
      7'd98: word = {POW2, XS, HS, NONE, NONE, TMP0, LNO, LNO, LSC1, KDIFF, NEXT, 1'b0, J0};
      7'd99: word = {MM, XS, HS, TMP0, TMP2, KL, LSC1, LSC1, LSC1, KZERO, RET, 1'b0, J0};

      // Window table of chain 0
      7'd100: word = {COPY, XS, H0, ACC, NONE, 7'd17, LSC1, LNO, LSC1, KZERO, TINIT, 1'b0, J0};
      7'd101: word = {MM, XS, H0, ACC, 7'd17, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd102: word = {COPY, XS, H0, ACC, NONE, TABI, LSC1, LNO, LSC1, KZERO, LTAB, 1'b0, 7'd101};
      7'd103: word = {NOP, XS, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, RET, 1'b0, J0};

      // Window loop of chain 0
      7'd104: word = {NOP, XS, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, WIN1, 1'b0, J0};
      7'd105: word = {MM, XS, H0, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd106: word = {MM, XS, H0, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd107: word = {MM, XS, H0, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd108: word = {MM, XS, H0, ACC, ACC, NXT, LSC1, LSC1, LSC1, KZERO, NEXT, 1'b1, J0};
      7'd109: word = {MM, XS, H0, ACC, TABW, NXT, LSC1, LSC1, LSC1, KZERO, LWIN, 1'b1, 7'd105};
      7'd110: word = {NOP, XS, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, RET, 1'b0, J0};

      // Release of MONTMUL and MODEXP. The result waits in slot 12 (W3), is copied
      // to HB and compared back against it, so a bad write into the output region
      // stops the job on a tag alarm or on VERIFY before the slot can open.
      7'd111: word = {COPY, XN, H0, 7'd12, NONE, HBOUT, LSC, LNO, LSC, KZERO, NEXT, 1'b0, J0};
      7'd112: word = {CMP, XN, H0, HBOUT, 7'd12, 7'd12, LSC, LSC, LSC, KZERO, VERI, 1'b0, J0};
      7'd113: word = {NOP, XN, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, FIN, 1'b0, J0};

      default: word = {NOP, XN, H0, NONE, NONE, NONE, LNO, LNO, LNO, KZERO, FIN, 1'b0, J0};
    endcase
  end

  assign op      = word[51:48];
  assign ctx     = word[47:46];
  assign chain   = word[45:44];
  assign opnd_a  = word[43:37];
  assign opnd_b  = word[36:30];
  assign opnd_d  = word[29:23];
  assign len_a   = word[22:20];
  assign len_b   = word[19:17];
  assign len_d   = word[16:14];
  assign pow_k   = word[13:12];
  assign ctl     = word[11:8];
  assign acc_upd = word[7];
  assign jump    = word[6:0];

endmodule
