// Lakebed-PKA shared widths, field positions and codes

`ifndef LKB_DEFS_VH
`define LKB_DEFS_VH

// Build size
`ifndef LKB_NUM_PE
`define LKB_NUM_PE 32
`endif
`ifndef LKB_MAX_WORDS
`define LKB_MAX_WORDS 128
`endif

// Words, lengths and residues
`define LKB_WORD_W 32
`define LKB_DWORD_W 64
`define LKB_LEN_W 8
`define LKB_BITS_W 13
`define LKB_RES_W 16
`define LKB_PE_W 5
`define LKB_ITER_W 8
`define LKB_WIDX_W 8
`define LKB_CYC_W 32

// Banks
`define LKB_BANK_W 3
`define LKB_NUM_BANKS 7
`define LKB_BANK_W0 3'd0
`define LKB_BANK_W1 3'd1
`define LKB_BANK_W2 3'd2
`define LKB_BANK_W3 3'd3
`define LKB_BANK_TB 3'd4
`define LKB_BANK_MD 3'd5
`define LKB_BANK_HB 3'd6
`define LKB_ADDR_W 12
`define LKB_ROW_W 11
`define LKB_BANK_WORDS 4096
`define LKB_BANK_ROWS 2048
`define LKB_ECC_W 7
`define LKB_CODE_W 39

// Read latency of an engine or host port, request cycle to data cycle
`define LKB_RD_LAT 3

// Engine read ports of lkb_opmem
`define LKB_NUM_RD 8
`define LKB_RD_ARR_A 0
`define LKB_RD_ARR_B 1
`define LKB_RD_ARR_NT 2
`define LKB_RD_ARR_N 3
`define LKB_RD_FADD_A 4
`define LKB_RD_FADD_B 5
`define LKB_RD_FADD_N 6
`define LKB_RD_SEQ_E 7

// Stream sideband carried through a port: {chain, slot, first, last, wmask}
`define LKB_SLOT_W 6
`define LKB_NUM_SLOTS 64
`define LKB_SIDE_W 11
`define LKB_SIDE_WMASK 1:0
`define LKB_SIDE_LAST 2
`define LKB_SIDE_FIRST 3
`define LKB_SIDE_SLOT 9:4
`define LKB_SIDE_CHAIN 10

// Slot ids
//   0..15  W0 to W3 working slots, four per bank (bank * 4 + n)
//   16..31 window table of the main chain (entry 0 to 15)
//   32..47 window table of the second chain (entry 0 to 15)
//   48..56 modulus streams in MD, three per context (N, N tilde, N prime)
//   57..62 R mod N and R^2 mod N in TB, two per context
//   63     I/O and output slot of the running job in HB
`define LKB_SLOT_TAB0 6'd16
`define LKB_SLOT_TAB1 6'd32
`define LKB_SLOT_MOD 6'd48
`define LKB_SLOT_RMOD 6'd57
`define LKB_SLOT_HB 6'd63

// Modulus contexts
`define LKB_CTX_W 2
`define LKB_CTX_N 2'd0
`define LKB_CTX_P 2'd1
`define LKB_CTX_Q 2'd2

// MD layout: context base + stream offset (words)
`define LKB_MD_CTX_STRIDE 12'd1024
`define LKB_MD_OFF_N 12'd0
`define LKB_MD_OFF_NT 12'd256
`define LKB_MD_OFF_NP 12'd512

// Datapath operation codes
`define LKB_OPC_W 4
`define LKB_OP_NOP 4'd0
`define LKB_OP_MM 4'd1
`define LKB_OP_PROD 4'd2
`define LKB_OP_PRODNT 4'd3
`define LKB_OP_ADD 4'd4
`define LKB_OP_SUB 4'd5
`define LKB_OP_CMP 4'd6
`define LKB_OP_DBL 4'd7
`define LKB_OP_CANON 4'd8
`define LKB_OP_COPY 4'd9
`define LKB_OP_CLEAR 4'd10
`define LKB_OP_NINV 4'd11
`define LKB_OP_MSUB 4'd12
`define LKB_OP_NORM 4'd13
`define LKB_OP_POW2 4'd14

// Operation descriptor, seq to datapath
`define LKB_OPND_W 21
`define LKB_OPND_SLOT 5:0
`define LKB_OPND_ADDR 17:6
`define LKB_OPND_BANK 20:18
`define LKB_OP_W 102
`define LKB_OP_CODE 3:0
`define LKB_OP_CHAIN 4
`define LKB_OP_CTX 6:5
`define LKB_OP_LEN_A 14:7
`define LKB_OP_LEN_B 22:15
`define LKB_OP_LEN_N 30:23
`define LKB_OP_LEN_D 38:31
`define LKB_OP_SRC_A 59:39
`define LKB_OP_SRC_B 80:60
`define LKB_OP_DST 101:81

// Array result stream word: {carry[32:0], sum[31:0]}
`define LKB_CSW_W 65
`define LKB_CSW_SUM 31:0
`define LKB_CSW_CARRY 64:32

// Alarm record
`define LKB_ASRC_W 4
`define LKB_ALARM_W 42
`define LKB_AL_DETAIL 15:0
`define LKB_AL_ITER 23:16
`define LKB_AL_WORD 31:24
`define LKB_AL_PE 36:32
`define LKB_AL_CHAIN 37
`define LKB_AL_SRC 41:38

// Alarm sources; codes 1 to 4 name a PE and may retire it
`define LKB_ASRC_NONE 4'd0
`define LKB_ASRC_PE_CSA 4'd1
`define LKB_ASRC_PE_REG 4'd2
`define LKB_ASRC_PE_QADD 4'd3
`define LKB_ASRC_PE_PASS 4'd4
`define LKB_ASRC_RING 4'd5
`define LKB_ASRC_FEED 4'd6
`define LKB_ASRC_FIXBUS 4'd7
`define LKB_ASRC_FADD 4'd8
`define LKB_ASRC_RES_MUL 4'd9
`define LKB_ASRC_RES_TAG 4'd10
`define LKB_ASRC_RES_CTX 4'd11
`define LKB_ASRC_SEQ 4'd12
`define LKB_ASRC_ECC 4'd13
`define LKB_ASRC_ARR_CTL 4'd14
`define LKB_ASRC_VERIFY 4'd15

// Error log actions
`define LKB_ACT_W 3
`define LKB_ACT_RETRY 3'd1
`define LKB_ACT_RETIRE 3'd2
`define LKB_ACT_ABORT 3'd3
`define LKB_ACT_LOCK 3'd4
`define LKB_ACT_FLUSH 3'd5
`define LKB_ACT_ROLLBACK 3'd6

// Jobs
`define LKB_JOBOP_W 4
`define LKB_JOB_MONTMUL 4'd1
`define LKB_JOB_MODEXP 4'd2
`define LKB_JOB_RSA_CRT 4'd3
`define LKB_TAG_W 16
`define LKB_KSLOT_W 1
`define LKB_IOSLOT_W 2
`define LKB_NUM_IOSLOTS 4

// Job descriptor, regs to seq
`define LKB_JOB_W 88
`define LKB_JOB_OPC 3:0
`define LKB_JOB_KSLOT 4
`define LKB_JOB_IOSLOT 6:5
`define LKB_JOB_TAG 22:7
`define LKB_JOB_NBITS 35:23
`define LKB_JOB_PBITS 48:36
`define LKB_JOB_QBITS 61:49
`define LKB_JOB_EBITS 74:62
`define LKB_JOB_DBITS 87:75

// Completion status
`define LKB_STAT_W 8
`define LKB_STAT_OK 8'h00
`define LKB_STAT_FAULT 8'h01
`define LKB_STAT_VERIFY 8'h02
`define LKB_STAT_CANCEL 8'h03
`define LKB_STAT_INVALID 8'h04

// HB map (word addresses)
`define LKB_HB_KEY_BASE 12'd0
`define LKB_HB_KEY_STRIDE 12'd1024
`define LKB_HB_IO_BASE 12'd2048
`define LKB_HB_IO_STRIDE 12'd512
`define LKB_KEY_OFF_N 12'd0
`define LKB_KEY_OFF_E 12'd256
`define LKB_KEY_OFF_P 12'd512
`define LKB_KEY_OFF_Q 12'd576
`define LKB_KEY_OFF_DP 12'd640
`define LKB_KEY_OFF_DQ 12'd712
`define LKB_KEY_OFF_QINV 12'd784
`define LKB_IO_OFF_A 12'd0
`define LKB_IO_OFF_B 12'd128
`define LKB_IO_OFF_OUT 12'd256
`define LKB_IO_OUT_WORDS 12'd128

// AXI4-Lite register offsets
`define LKB_REG_AW 8
`define LKB_REG_ID 8'h00
`define LKB_REG_CTRL 8'h04
`define LKB_REG_STATUS 8'h08
`define LKB_REG_INT_EN 8'h0C
`define LKB_REG_INT_STATUS 8'h10
`define LKB_REG_FLUSH 8'h14
`define LKB_REG_JOB_DESC0 8'h20
`define LKB_REG_JOB_DESC1 8'h24
`define LKB_REG_JOB_DESC2 8'h28
`define LKB_REG_JOB_DESC3 8'h2C
`define LKB_REG_JOB_SUBMIT 8'h30
`define LKB_REG_CQ_HEAD0 8'h40
`define LKB_REG_CQ_HEAD1 8'h44
`define LKB_REG_CQ_POP 8'h48
`define LKB_REG_ABORT_COUNT 8'h50
`define LKB_REG_ABORT_THRESH 8'h54
`define LKB_REG_RETIRED 8'h58
`define LKB_REG_ECC_CORR 8'h5C
`define LKB_REG_ECC_UNCORR 8'h60
`define LKB_REG_CYC_JOB 8'h64
`define LKB_REG_CYC_MUL 8'h68
`define LKB_REG_ELOG_STATUS 8'h70
`define LKB_REG_ELOG_SEL 8'h74
`define LKB_REG_ELOG_DATA0 8'h78
`define LKB_REG_ELOG_DATA1 8'h7C
`define LKB_ID_VALUE 32'h4C4B_4101
`define LKB_ABORT_THRESH_RESET 8'd4

// Error log entry
`define LKB_ELOG_W 64
`define LKB_ELOG_DEPTH 16
`define LKB_ELOG_SRC 3:0
`define LKB_ELOG_ACT 6:4
`define LKB_ELOG_CHAIN 7
`define LKB_ELOG_PE 12:8
`define LKB_ELOG_WORD 20:13
`define LKB_ELOG_ITER 28:21
`define LKB_ELOG_DETAIL 47:32
`define LKB_ELOG_TAG 63:48

// AXI widths
`define LKB_AXIL_AW 8
`define LKB_AXI_AW 16
`define LKB_AXI_IDW 4

`endif
