// Operand memory: seven SECDED-protected banks shared by the engine and the host
//
// A request is steered to its bank and registered, the bank's macros are
// clocked in the next cycle, and in the cycle after that the words are
// corrected and registered for the port, so data returns LKB_RD_LAT cycles
// after the request. The engine units keep every bank to one row access per
// cycle, and there is no arbitration between engine ports. The sweep and the
// slot clear take their bank first, and the host gets HB only in cycles that
// the engine leaves it free.

`include "lkb_defs.vh"

module lkb_opmem (
    input wire clk,
    input wire rst_n,

    // Engine read ports
    input  wire [             `LKB_NUM_RD-1:0] rd_req,
    input  wire [ `LKB_NUM_RD*`LKB_BANK_W-1:0] rd_bank,
    input  wire [  `LKB_NUM_RD*`LKB_ROW_W-1:0] rd_row,
    input  wire [ `LKB_NUM_RD*`LKB_SIDE_W-1:0] rd_side,
    output wire [             `LKB_NUM_RD-1:0] rd_valid,
    output wire [`LKB_NUM_RD*`LKB_DWORD_W-1:0] rd_data,
    output wire [ `LKB_NUM_RD*`LKB_SIDE_W-1:0] rd_side_out,

    // Engine write port
    input wire                    wr_req,
    input wire [ `LKB_BANK_W-1:0] wr_bank,
    input wire [  `LKB_ROW_W-1:0] wr_row,
    input wire [`LKB_DWORD_W-1:0] wr_data,
    input wire [ `LKB_SIDE_W-1:0] wr_side,

    // Residue of the engine write as encoded
    output wire                    wr_res_valid,
    output wire                    wr_res_chain,
    output wire [2*`LKB_RES_W-1:0] wr_res,

    // Host port, HB only
    input  wire                    host_req,
    input  wire                    host_we,
    input  wire [  `LKB_ROW_W-1:0] host_row,
    input  wire [`LKB_DWORD_W-1:0] host_wdata,
    output wire                    host_gnt,
    output wire                    host_rvalid,
    output wire [`LKB_DWORD_W-1:0] host_rdata,
    output wire                    host_rerr,

    // Slot clear
    input  wire                   clr_req,
    input  wire [`LKB_BANK_W-1:0] clr_bank,
    input  wire [ `LKB_ROW_W-1:0] clr_row,
    input  wire [ `LKB_LEN_W-1:0] clr_rows,
    output wire                   clr_busy,

    // Sweep
    input  wire sweep_req,
    output wire sweep_busy,

    // ECC counters and alarm
    output wire [  `LKB_CYC_W-1:0] ecc_corr_count,
    output wire [  `LKB_CYC_W-1:0] ecc_uncorr_count,
    output wire                    alarm_valid,
    output wire [`LKB_ALARM_W-1:0] alarm,
    output wire                    alarm_one
);

  localparam NUM_RD = `LKB_NUM_RD;
  localparam NUM_BANKS = `LKB_NUM_BANKS;
  localparam BANK_W = `LKB_BANK_W;
  localparam ROW_W = `LKB_ROW_W;
  localparam SIDE_W = `LKB_SIDE_W;
  localparam WORD_W = `LKB_WORD_W;
  localparam DWORD_W = `LKB_DWORD_W;
  localparam CODE_W = `LKB_CODE_W;
  localparam COUNT_W = `LKB_CYC_W;
  localparam ALARM_W = `LKB_ALARM_W;
  localparam NUM_WORDS = 2 * NUM_BANKS;
  localparam INCREMENT_W = 4;
  localparam [BANK_W-1:0] HB = `LKB_BANK_HB;

  // Zero writers
  wire              sweep_busy_int;
  wire [ ROW_W-1:0] sweep_row;
  wire              clear_busy;
  wire [BANK_W-1:0] clear_bank;
  wire [ ROW_W-1:0] clear_row;

  lkb_sweep u_sweep (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_req (sweep_req),
      .sweep_busy(sweep_busy_int),
      .sweep_row (sweep_row),
      .clr_req   (clr_req),
      .clr_bank  (clr_bank),
      .clr_row   (clr_row),
      .clr_rows  (clr_rows),
      .clr_busy  (clear_busy),
      .clear_bank(clear_bank),
      .clear_row (clear_row)
  );

  assign sweep_busy = sweep_busy_int;
  assign clr_busy   = clear_busy;

  // Write data encoding
  wire [ DWORD_W-1:0] write_data = wr_data;
  wire [2*CODE_W-1:0] write_code;
  wire [2*CODE_W-1:0] host_code;
  wire [  CODE_W-1:0] zero_word_code;
  wire [2*CODE_W-1:0] zero_code;

  genvar word;
  generate
    for (word = 0; word < 2; word = word + 1) begin : g_encode
      lkb_secded_enc u_write_enc (
          .data(write_data[word*WORD_W+:WORD_W]),
          .code(write_code[word*CODE_W+:CODE_W])
      );

      lkb_secded_enc u_host_enc (
          .data(host_wdata[word*WORD_W+:WORD_W]),
          .code(host_code[word*CODE_W+:CODE_W])
      );
    end
  endgenerate

  lkb_secded_enc u_zero_enc (
      .data({WORD_W{1'b0}}),
      .code(zero_word_code)
  );

  assign zero_code = {2{zero_word_code}};

  // Only the word mask and chain of the write sideband matter here. The other
  // fields are for lkb_resid, which taps the port itself.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [SIDE_W-1:0] write_side = wr_side;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [       1:0] write_mask = write_side[`LKB_SIDE_WMASK];

  // Live requests
  wire    [NUM_RD-1:0] read_live = rd_req & {NUM_RD{~sweep_busy_int}};
  wire                 write_live = wr_req && !sweep_busy_int;

  // Host grant
  reg                  hb_named;
  integer              port;

  always @(*) begin
    hb_named = (wr_req && (wr_bank == HB)) || (clear_busy && (clear_bank == HB));
    for (port = 0; port < NUM_RD; port = port + 1) begin
      if (rd_req[port] && (rd_bank[port*BANK_W+:BANK_W] == HB)) hb_named = 1'b1;
    end
  end

  // The host is also refused in the cycle of a sweep request, so nothing from
  // the host lands once a zeroize has been asked for
  assign host_gnt = host_req && rst_n && !sweep_busy_int && !sweep_req && !hb_named;

  // Bank selection and banks
  wire [NUM_BANKS*DWORD_W-1:0] bank_data;
  wire [        NUM_WORDS-1:0] bank_corrected;
  wire [        NUM_WORDS-1:0] bank_uncorrectable;
  wire [        NUM_BANKS-1:0] bank_host;
  wire [        NUM_BANKS-1:0] bank_chain;
  wire [        NUM_BANKS-1:0] bank_array;
  wire [  NUM_BANKS*ROW_W-1:0] bank_row;
  wire [        NUM_BANKS-1:0] bank_write_taken;

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      reg     [  NUM_RD-1:0] read_hit;
      wire    [  NUM_RD-1:0] read_first;
      reg     [   ROW_W-1:0] read_row;
      reg     [         1:0] read_mask;
      reg                    read_chain;
      reg                    array_access_reg;
      reg                    array_decode_reg;
      // Only the word mask and chain of a read sideband are used here
      /* verilator lint_off UNUSEDSIGNAL */
      reg     [  SIDE_W-1:0] side;
      /* verilator lint_on UNUSEDSIGNAL */
      wire                   clear_hit;
      wire                   write_hit;
      wire                   host_hit;
      reg                    req_read;
      reg     [         1:0] req_write;
      reg     [   ROW_W-1:0] req_row;
      reg     [2*CODE_W-1:0] req_code;
      reg     [         1:0] req_check;
      reg                    req_host;
      integer                index;
      integer                candidate;

      always @(*) begin
        for (index = 0; index < NUM_RD; index = index + 1) begin
          read_hit[index] = read_live[index] && (rd_bank[index*BANK_W+:BANK_W] == bank);
        end
      end

      // A collision is a unit's fault and is flagged by the checker. The
      // lowest port still gets the bank so the outcome is defined.
      assign read_first = read_hit & ~(read_hit - 1'b1);

      always @(*) begin
        read_row   = {ROW_W{1'b0}};
        read_mask  = 2'b00;
        read_chain = 1'b0;
        side       = {SIDE_W{1'b0}};
        for (candidate = 0; candidate < NUM_RD; candidate = candidate + 1) begin
          if (read_first[candidate]) begin
            side       = rd_side[candidate*SIDE_W+:SIDE_W];
            read_row   = read_row | rd_row[candidate*ROW_W+:ROW_W];
            read_mask  = read_mask | side[`LKB_SIDE_WMASK];
            read_chain = read_chain | side[`LKB_SIDE_CHAIN];
          end
        end
      end

      // Beside the bank's chain pipeline: the read came from an array port
      always @(posedge clk) begin
        array_access_reg <= |read_first[`LKB_RD_ARR_N:`LKB_RD_ARR_A];
        array_decode_reg <= array_access_reg;
      end
      assign bank_array[bank] = array_decode_reg;

      assign clear_hit = clear_busy && (clear_bank == bank);
      assign write_hit = write_live && (wr_bank == bank);
      assign bank_write_taken[bank] = write_hit && !clear_hit;
      assign host_hit = (bank == HB) && host_gnt;

      // Priority: sweep, clear, write, reads, host
      always @(*) begin
        req_read  = 1'b0;
        req_write = 2'b00;
        req_row   = read_row;
        req_code  = zero_code;
        req_check = 2'b00;
        req_host  = 1'b0;
        if (sweep_busy_int) begin
          req_write = 2'b11;
          req_row   = sweep_row;
        end else if (clear_hit) begin
          req_write = 2'b11;
          req_row   = clear_row;
        end else if (write_hit) begin
          req_write = write_mask;
          req_row   = wr_row;
          req_code  = write_code;
        end else if (read_hit != {NUM_RD{1'b0}}) begin
          req_read  = 1'b1;
          req_check = read_mask;
        end else if (host_hit) begin
          req_row = host_row;
          if (host_we) begin
            req_write = 2'b11;
            req_code  = host_code;
          end else begin
            req_read  = 1'b1;
            req_check = 2'b11;
            req_host  = 1'b1;
          end
        end
      end

      lkb_bank u_bank (
          .clk             (clk),
          .rst_n           (rst_n),
          .req_read        (req_read),
          .req_write       (req_write),
          .req_row         (req_row),
          .req_code        (req_code),
          .req_check       (req_check),
          .req_host        (req_host),
          .req_chain       (read_chain),
          .rd_data         (bank_data[bank*DWORD_W+:DWORD_W]),
          .rd_corrected    (bank_corrected[2*bank+:2]),
          .rd_uncorrectable(bank_uncorrectable[2*bank+:2]),
          .rd_host         (bank_host[bank]),
          .rd_chain        (bank_chain[bank]),
          .rd_row          (bank_row[bank*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // Residue of the engine write as it goes to the macros. It is taken from the
  // data field of the codes, after the encoders, and a write that no bank took
  // counts as zero, so lkb_resid sees the row that was really stored.
  localparam RES_W = `LKB_RES_W;

  wire [        1:0] taken_mask = write_mask & {2{|bank_write_taken}};
  wire [  RES_W-1:0] stored_res0;
  wire [  RES_W-1:0] stored_res1;
  reg                wr_res_valid_reg;
  reg                wr_res_chain_reg;
  reg  [2*RES_W-1:0] wr_res_reg;

  lkb_res_add u_stored_res0 (
      .a  (write_code[15:0] & {RES_W{taken_mask[0]}}),
      .b  (write_code[31:16] & {RES_W{taken_mask[0]}}),
      .sum(stored_res0)
  );

  lkb_res_add u_stored_res1 (
      .a  (write_code[CODE_W+15:CODE_W] & {RES_W{taken_mask[1]}}),
      .b  (write_code[CODE_W+31:CODE_W+16] & {RES_W{taken_mask[1]}}),
      .sum(stored_res1)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_res_valid_reg <= 1'b0;
      wr_res_chain_reg <= 1'b0;
      wr_res_reg       <= {2 * RES_W{1'b0}};
    end else begin
      wr_res_valid_reg <= wr_req;
      wr_res_chain_reg <= write_side[`LKB_SIDE_CHAIN];
      wr_res_reg       <= {stored_res1, stored_res0};
    end
  end

  assign wr_res_valid = wr_res_valid_reg;
  assign wr_res_chain = wr_res_chain_reg;
  assign wr_res       = wr_res_reg;

  // Port pipeline
  reg     [        NUM_RD-1:0] port_valid_access_reg;
  reg     [        NUM_RD-1:0] port_valid_decode_reg;
  reg     [ NUM_RD*BANK_W-1:0] port_bank_access_reg;
  reg     [ NUM_RD*BANK_W-1:0] port_bank_decode_reg;
  reg     [ NUM_RD*SIDE_W-1:0] port_side_access_reg;
  reg     [ NUM_RD*SIDE_W-1:0] port_side_decode_reg;
  reg     [        NUM_RD-1:0] rd_valid_reg;
  reg     [NUM_RD*DWORD_W-1:0] rd_data_reg;
  reg     [NUM_RD*DWORD_W-1:0] rd_data_next;
  reg     [ NUM_RD*SIDE_W-1:0] rd_side_reg;
  reg                          host_read_access_reg;
  reg                          host_read_decode_reg;
  reg                          host_rvalid_reg;
  reg     [       DWORD_W-1:0] host_rdata_reg;
  reg                          host_rerr_reg;
  integer                      source;
  integer                      mux_port;
  integer                      load_port;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_valid_access_reg <= {NUM_RD{1'b0}};
      port_valid_decode_reg <= {NUM_RD{1'b0}};
      rd_valid_reg          <= {NUM_RD{1'b0}};
      host_read_access_reg  <= 1'b0;
      host_read_decode_reg  <= 1'b0;
      host_rvalid_reg       <= 1'b0;
      host_rerr_reg         <= 1'b0;
    end else begin
      port_valid_access_reg <= read_live;
      port_valid_decode_reg <= port_valid_access_reg;
      rd_valid_reg          <= port_valid_decode_reg;
      host_read_access_reg  <= host_gnt && !host_we;
      host_read_decode_reg  <= host_read_access_reg;
      host_rvalid_reg       <= host_read_decode_reg;
      host_rerr_reg         <= host_read_decode_reg && (bank_uncorrectable[2*HB+:2] != 2'b00);
    end
  end

  always @(posedge clk) begin
    port_bank_access_reg <= rd_bank;
    port_bank_decode_reg <= port_bank_access_reg;
    port_side_access_reg <= rd_side;
    port_side_decode_reg <= port_side_access_reg;
  end

  always @(*) begin
    rd_data_next = {NUM_RD * DWORD_W{1'b0}};
    for (mux_port = 0; mux_port < NUM_RD; mux_port = mux_port + 1) begin
      for (source = 0; source < NUM_BANKS; source = source + 1) begin
        if (port_bank_decode_reg[mux_port*BANK_W+:BANK_W] == source[BANK_W-1:0]) begin
          rd_data_next[mux_port*DWORD_W+:DWORD_W] = bank_data[source*DWORD_W+:DWORD_W];
        end
      end
    end
  end

  // Read data and side fields are reset, because the read streams pass them on to reset
  // registers of lkb_resid and the window in every cycle, valid or not
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_data_reg    <= {NUM_RD * DWORD_W{1'b0}};
      rd_side_reg    <= {NUM_RD * SIDE_W{1'b0}};
      host_rdata_reg <= {DWORD_W{1'b0}};
    end else begin
      for (load_port = 0; load_port < NUM_RD; load_port = load_port + 1) begin
        if (port_valid_decode_reg[load_port]) begin
          rd_data_reg[load_port*DWORD_W+:DWORD_W] <= rd_data_next[load_port*DWORD_W+:DWORD_W];
          rd_side_reg[load_port*SIDE_W+:SIDE_W]   <= port_side_decode_reg[load_port*SIDE_W+:SIDE_W];
        end
      end
      if (host_read_decode_reg) host_rdata_reg <= bank_data[HB*DWORD_W+:DWORD_W];
    end
  end

  assign rd_valid    = rd_valid_reg;
  assign rd_data     = rd_data_reg;
  assign rd_side_out = rd_side_reg;
  assign host_rvalid = host_rvalid_reg;
  assign host_rdata  = host_rdata_reg;
  assign host_rerr   = host_rerr_reg;

  // ECC events
  // Errors are taken from the words a read marks valid (every word for the
  // host). The alarm follows the data by one cycle and names the lowest bank,
  // even word first, when several words fail in one cycle.
  reg     [      NUM_WORDS-1:0] corrected_reg;
  reg     [      NUM_WORDS-1:0] uncorrectable_reg;
  reg     [      NUM_WORDS-1:0] engine_uncorrectable_reg;
  reg     [      NUM_BANKS-1:0] event_chain_reg;
  reg     [      NUM_BANKS-1:0] event_array_reg;
  reg     [NUM_BANKS*ROW_W-1:0] event_row_reg;
  reg                           alarm_valid_reg;
  reg                           alarm_valid_next;
  reg     [        ALARM_W-1:0] alarm_reg;
  reg     [        ALARM_W-1:0] alarm_next;
  reg     [    INCREMENT_W-1:0] corr_increment_reg;
  reg     [    INCREMENT_W-1:0] corr_increment_next;
  reg     [    INCREMENT_W-1:0] uncorr_increment_reg;
  reg     [    INCREMENT_W-1:0] uncorr_increment_next;
  reg     [        COUNT_W-1:0] corr_count_reg;
  reg     [        COUNT_W-1:0] corr_count_next;
  reg     [        COUNT_W-1:0] uncorr_count_reg;
  reg     [        COUNT_W-1:0] uncorr_count_next;
  reg     [         BANK_W-1:0] alarm_bank;
  reg     [            ROW_W:0] alarm_address;
  reg                           alarm_chain;
  reg     [                1:0] alarm_chains;
  reg                           alarm_shared;
  reg                           alarm_one_reg;
  reg                           alarm_one_next;
  wire    [      NUM_WORDS-1:0] engine_uncorrectable;
  wire    [          COUNT_W:0] corr_sum;
  wire    [          COUNT_W:0] uncorr_sum;
  integer                       slot;

  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_event
      assign engine_uncorrectable[2*bank+:2] = bank_uncorrectable[2*bank+:2] &
                                               {2{~bank_host[bank]}};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      corrected_reg            <= {NUM_WORDS{1'b0}};
      uncorrectable_reg        <= {NUM_WORDS{1'b0}};
      engine_uncorrectable_reg <= {NUM_WORDS{1'b0}};
    end else begin
      corrected_reg            <= bank_corrected;
      uncorrectable_reg        <= bank_uncorrectable;
      engine_uncorrectable_reg <= engine_uncorrectable;
    end
  end

  always @(posedge clk) begin
    event_chain_reg <= bank_chain;
    event_array_reg <= bank_array;
    event_row_reg   <= bank_row;
  end

  // Alarm record and counter increments
  always @(*) begin
    alarm_bank    = {BANK_W{1'b0}};
    alarm_address = {(ROW_W + 1) {1'b0}};
    alarm_chain   = 1'b0;
    alarm_chains  = 2'b00;
    alarm_shared  = 1'b0;
    for (slot = NUM_WORDS - 1; slot >= 0; slot = slot - 1) begin
      if (engine_uncorrectable_reg[slot]) begin
        alarm_bank    = slot[BANK_W:1];
        alarm_address = {event_row_reg[slot[BANK_W:1]*ROW_W+:ROW_W], slot[0]};
        alarm_chain   = event_chain_reg[slot[BANK_W:1]];
        if (event_array_reg[slot[BANK_W:1]]) alarm_chains[alarm_chain] = 1'b1;
        else alarm_shared = 1'b1;
      end
    end

    // A word that the array read for one operation belongs to that operation's chain. Reads of
    // lkb_fadd and of the exponent have no chain that the retry of one chain could use.
    alarm_one_next             = !alarm_shared && (alarm_chains[0] != alarm_chains[1]);

    alarm_valid_next           = (engine_uncorrectable_reg != {NUM_WORDS{1'b0}});
    alarm_next                 = {ALARM_W{1'b0}};
    alarm_next[`LKB_AL_SRC]    = `LKB_ASRC_ECC;
    alarm_next[`LKB_AL_CHAIN]  = alarm_chain;
    alarm_next[`LKB_AL_DETAIL] = {1'b0, alarm_bank, alarm_address};

    corr_increment_next        = {INCREMENT_W{1'b0}};
    uncorr_increment_next      = {INCREMENT_W{1'b0}};
    for (slot = 0; slot < NUM_WORDS; slot = slot + 1) begin
      corr_increment_next   = corr_increment_next + corrected_reg[slot];
      uncorr_increment_next = uncorr_increment_next + uncorrectable_reg[slot];
    end
  end

  // Saturating counters
  assign corr_sum   = {1'b0, corr_count_reg} + {{(COUNT_W + 1 - INCREMENT_W) {1'b0}}, corr_increment_reg};
  assign uncorr_sum = {1'b0, uncorr_count_reg} + {{(COUNT_W + 1 - INCREMENT_W) {1'b0}}, uncorr_increment_reg};

  always @(*) begin
    corr_count_next   = corr_sum[COUNT_W] ? {COUNT_W{1'b1}} : corr_sum[COUNT_W-1:0];
    uncorr_count_next = uncorr_sum[COUNT_W] ? {COUNT_W{1'b1}} : uncorr_sum[COUNT_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alarm_valid_reg      <= 1'b0;
      alarm_reg            <= {ALARM_W{1'b0}};
      alarm_one_reg        <= 1'b0;
      corr_increment_reg   <= {INCREMENT_W{1'b0}};
      uncorr_increment_reg <= {INCREMENT_W{1'b0}};
      corr_count_reg       <= {COUNT_W{1'b0}};
      uncorr_count_reg     <= {COUNT_W{1'b0}};
    end else begin
      alarm_valid_reg      <= alarm_valid_next;
      alarm_reg            <= alarm_next;
      alarm_one_reg        <= alarm_one_next;
      corr_increment_reg   <= corr_increment_next;
      uncorr_increment_reg <= uncorr_increment_next;
      corr_count_reg       <= corr_count_next;
      uncorr_count_reg     <= uncorr_count_next;
    end
  end

  assign alarm_valid      = alarm_valid_reg;
  assign alarm            = alarm_reg;
  assign alarm_one        = alarm_one_reg;
  assign ecc_corr_count   = corr_count_reg;
  assign ecc_uncorr_count = uncorr_count_reg;

endmodule
