// Reference model, driver and scoreboard of the operand memory testbench

`include "lkb_defs.vh"

package lkb_opmem_tb_pkg;

  localparam int NUM_RD = `LKB_NUM_RD;
  localparam int NUM_BANKS = `LKB_NUM_BANKS;
  localparam int ROWS = `LKB_BANK_ROWS;
  localparam int SIDE_W = `LKB_SIDE_W;
  localparam int LAT = `LKB_RD_LAT;
  localparam int HB = 6;
  localparam int COUNT_W = `LKB_CYC_W;
  localparam int ALARM_W = `LKB_ALARM_W;
  localparam int SWEEP_CYCLES = ROWS;

  // The alarm record follows the read data by one cycle
  localparam int ALARM_LAT = LAT + 1;

  // Counter increments are visible three cycles after the data
  localparam int SETTLE = LAT + 4;

  typedef logic [31:0] word_t;
  typedef logic [63:0] row_t;
  typedef logic [38:0] code_t;
  typedef logic [SIDE_W-1:0] side_t;

  class lkb_opmem_score;
    int unsigned passed;
    int unsigned failed;

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 400) $display("FAIL at %0t: %s", $time, what);
      end
    endfunction
  endclass

  // Extended Hamming (39,32), built from Hamming positions 1 to 38: check j
  // sits at position 2^j, data fills the other positions in order, and bit 38
  // of the stored code is the parity of the whole word. Stored layout is
  // {parity, checks 5..0, data} with checks 0 and 1 inverted.
  function automatic code_t ref_encode(word_t data);
    logic [38:0] position_bit;
    logic [ 5:0] checks;
    int          next_data;
    position_bit = '0;
    next_data = 0;
    for (int position = 1; position <= 38; position++) begin
      if ((position & (position - 1)) != 0) begin
        position_bit[position] = data[next_data];
        next_data++;
      end
    end
    for (int check = 0; check < 6; check++) begin
      checks[check] = 1'b0;
      for (int position = 1; position <= 38; position++) begin
        if (position[check] && position != (1 << check)) checks[check] ^= position_bit[position];
      end
      position_bit[1<<check] = checks[check];
    end
    return {^position_bit, checks ^ 6'b000011, data};
  endfunction

  // Decode by summing the positions of the set bits: 0 clean, 1 corrected,
  // 2 uncorrectable. Odd parity with a syndrome past position 38 is taken as
  // uncorrectable.
  function automatic int ref_decode(code_t code, output word_t data);
    logic [38:0] position_bit;
    int          syndrome;
    int          next_data;
    bit          parity;
    position_bit = '0;
    next_data    = 0;
    for (int position = 1; position <= 38; position++) begin
      if ((position & (position - 1)) != 0) begin
        position_bit[position] = code[next_data];
        next_data++;
      end else begin
        position_bit[position] = code[32+$clog2(position)] ^ (position <= 2);
      end
    end
    syndrome = 0;
    for (int position = 1; position <= 38; position++) begin
      if (position_bit[position]) syndrome ^= position;
    end
    parity = ^code;
    if (parity && syndrome <= 38) position_bit[syndrome] = ~position_bit[syndrome];
    next_data = 0;
    for (int position = 1; position <= 38; position++) begin
      if ((position & (position - 1)) != 0) begin
        data[next_data] = position_bit[position];
        next_data++;
      end
    end
    if (!parity && syndrome == 0) return 0;
    if (parity && syndrome <= 38) return 1;
    return 2;
  endfunction

  class lkb_opmem_ref;
    word_t data [NUM_BANKS][ROWS][2];
    code_t flips[NUM_BANKS][ROWS][2];

    function new();
      zero_all();
    endfunction

    function void zero_all();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int row = 0; row < ROWS; row++) begin
          for (int word = 0; word < 2; word++) begin
            data[bank][row][word]  = '0;
            flips[bank][row][word] = '0;
          end
        end
      end
    endfunction

    function void write(int bank, int row, logic [1:0] mask, row_t value);
      for (int word = 0; word < 2; word++) begin
        if (mask[word]) begin
          data[bank][row][word]  = value[32*word+:32];
          flips[bank][row][word] = '0;
        end
      end
    endfunction

    function row_t read(int bank, int row);
      return {data[bank][row][1], data[bank][row][0]};
    endfunction

    function int errors(int bank, int row, int word);
      return $countones(flips[bank][row][word]);
    endfunction

    function code_t stored(int bank, int row, int word);
      return ref_encode(data[bank][row][word]) ^ flips[bank][row][word];
    endfunction
  endclass

  typedef struct {
    longint     due;
    row_t       data;
    logic [1:0] data_ok;
    side_t      side;
    int         bank;
    int         row;
  } read_expect_t;

  typedef struct {
    longint     due;
    row_t       data;
    logic [1:0] data_ok;
    bit         rerr;
    int         row;
  } host_expect_t;

  typedef struct {
    longint             due;
    logic [ALARM_W-1:0] alarm;
    bit                 one;
  } alarm_expect_t;

  class lkb_opmem_env;
    virtual lkb_opmem_if              bus;
    lkb_opmem_ref                     model;
    lkb_opmem_score                   score;
    longint                           cycle;
    bit                               armed;

    // Random traffic
    bit                               traffic;
    int                               read_percent                  = 45;
    int                               write_percent                 = 40;
    int                               host_percent                  = 40;
    int                               clear_percent                 = 1;
    int                               follow_percent                = 50;
    int                               row_base;
    int                               row_span                      = 16;
    int                               clear_rows_max                = 8;

    // Collisions are allowed and read data is not checked
    bit                               collision_mode;

    // Requests of the next cycle, set by directed tests or the generator
    bit                               rst_n                         = 1'b0;
    bit                  [NUM_RD-1:0] rd_req;
    int                               rd_bank         [NUM_RD];
    int                               rd_row          [NUM_RD];
    side_t                            rd_side         [NUM_RD];
    bit                               wr_req;
    int                               wr_bank;
    int                               wr_row;
    row_t                             wr_data;
    side_t                            wr_side;
    bit                               host_req;
    bit                               host_we;
    int                               host_row;
    row_t                             host_wdata;
    bit                               clr_req;
    int                               clr_bank;
    int                               clr_row;
    int                               clr_rows;
    bit                               sweep_req;

    // Expected state of the current cycle
    bit                               exp_sweep_busy;
    int                               sweep_left;
    bit                               exp_clear_busy;
    int                               clear_bank;
    int                               clear_left;
    longint                           exp_corr;
    longint                           exp_uncorr;
    read_expect_t                     port_queue      [NUM_RD] [$];
    host_expect_t                     host_queue      [     $];
    alarm_expect_t                    alarm_queue     [     $];

    // Statistics of host grants
    int unsigned                      host_grants;
    int unsigned                      host_denials;
    int unsigned                      reads_checked;
    bit                               last_write;
    int                               last_write_bank;
    int                               last_write_row;

    function new(virtual lkb_opmem_if bus, lkb_opmem_score score);
      this.bus   = bus;
      this.score = score;
      model      = new();
      clear_requests();
    endfunction

    function void clear_requests();
      rd_req    = '0;
      wr_req    = 1'b0;
      host_req  = 1'b0;
      host_we   = 1'b0;
      clr_req   = 1'b0;
      sweep_req = 1'b0;
      for (int port = 0; port < NUM_RD; port++) begin
        rd_bank[port] = 0;
        rd_row[port]  = 0;
        rd_side[port] = '0;
      end
    endfunction

    function int random_row();
      return (row_base + $urandom_range(0, row_span - 1)) % ROWS;
    endfunction

    // Random requests that keep every bank within budget
    function void generate_traffic();
      bit [NUM_BANKS-1:0] used;
      int                 bank;
      used = '0;
      if (exp_clear_busy) used[clear_bank] = 1'b1;

      if ($urandom_range(0, 99) < write_percent) begin
        bank = pick_bank(used);
        if (bank >= 0) begin
          used[bank] = 1'b1;
          wr_req     = 1'b1;
          wr_bank    = bank;
          wr_row     = random_row();
          wr_data    = {$urandom, $urandom};
          wr_side    = side_t'($urandom);
          if ($urandom_range(0, 3) != 0) wr_side[1:0] = 2'b11;
        end
      end

      if (!exp_clear_busy && $urandom_range(0, 99) < clear_percent) begin
        bank = pick_bank(used);
        if (bank >= 0) begin
          used[bank] = 1'b1;
          clr_req    = 1'b1;
          clr_bank   = bank;
          clr_row    = random_row();
          clr_rows   = $urandom_range(0, clear_rows_max);
        end
      end

      for (int port = 0; port < NUM_RD; port++) begin
        if ($urandom_range(0, 99) < read_percent) begin
          if (last_write && !used[last_write_bank] && $urandom_range(0, 99) < follow_percent) begin
            bank = last_write_bank;
            rd_row[port] = last_write_row;
          end else begin
            bank = pick_bank(used);
            rd_row[port] = random_row();
          end
          if (bank >= 0) begin
            used[bank]    = 1'b1;
            rd_req[port]  = 1'b1;
            rd_bank[port] = bank;
            rd_side[port] = side_t'($urandom);
            if ($urandom_range(0, 3) != 0) rd_side[port][1:0] = 2'b11;
          end
        end
      end

      if ($urandom_range(0, 99) < host_percent) begin
        host_req   = 1'b1;
        host_we    = 1'($urandom_range(0, 1));
        host_row   = random_row();
        host_wdata = {$urandom, $urandom};
      end
    endfunction

    function int pick_bank(bit [NUM_BANKS-1:0] used);
      int free[$];
      for (int bank = 0; bank < NUM_BANKS; bank++) if (!used[bank]) free.push_back(bank);
      if (free.size() == 0) return -1;
      return free[$urandom_range(0, free.size()-1)];
    endfunction

    function void drive();
      bus.rst_n      = rst_n;
      bus.rd_req     = rd_req;
      bus.wr_req     = wr_req;
      bus.wr_bank    = 3'(wr_bank);
      bus.wr_row     = 11'(wr_row);
      bus.wr_data    = wr_data;
      bus.wr_side    = wr_side;
      bus.host_req   = host_req;
      bus.host_we    = host_we;
      bus.host_row   = 11'(host_row);
      bus.host_wdata = host_wdata;
      bus.clr_req    = clr_req;
      bus.clr_bank   = 3'(clr_bank);
      bus.clr_row    = 11'(clr_row);
      bus.clr_rows   = 8'(clr_rows);
      bus.sweep_req  = sweep_req;
      for (int port = 0; port < NUM_RD; port++) begin
        bus.rd_bank[port*3+:3]           = 3'(rd_bank[port]);
        bus.rd_row[port*11+:11]          = 11'(rd_row[port]);
        bus.rd_side[port*SIDE_W+:SIDE_W] = rd_side[port];
      end
    endfunction

    // Outputs of the current cycle against the expectations
    function void check_outputs();
      bit            valid;
      row_t          data;
      side_t         side;
      read_expect_t  read;
      host_expect_t  host;
      alarm_expect_t expected_alarm;
      bit            due;

      score.check(bus.sweep_busy === exp_sweep_busy, $sformatf(
                  "sweep_busy %b, expected %b (cycle %0d)", bus.sweep_busy, exp_sweep_busy, cycle));
      score.check(bus.clr_busy === exp_clear_busy, $sformatf(
                  "clr_busy %b, expected %b (cycle %0d)", bus.clr_busy, exp_clear_busy, cycle));

      for (int port = 0; port < NUM_RD; port++) begin
        valid = bus.rd_valid[port];
        due   = port_queue[port].size() > 0 && port_queue[port][0].due == cycle;
        if (valid !== due) begin
          score.check(0, $sformatf(
                      "port %0d rd_valid %b, expected %b (cycle %0d)", port, valid, due, cycle));
        end
        if (due) begin
          read = port_queue[port].pop_front();
          if (valid === 1'b1) begin
            data = bus.rd_data[port*64+:64];
            side = bus.rd_side_out[port*SIDE_W+:SIDE_W];
            score.check(side === read.side, $sformatf(
                        "port %0d side %h, expected %h", port, side, read.side));
            for (int word = 0; word < 2; word++) begin
              if (read.data_ok[word] && !collision_mode) begin
                reads_checked++;
                score.check(data[32*word+:32] === read.data[32*word+:32], $sformatf(
                            "port %0d bank %0d row %0d word %0d: %h, expected %h",
                            port,
                            read.bank,
                            read.row,
                            word,
                            data[32*word+:32],
                            read.data[32*word+:32]
                            ));
              end
            end
          end
        end
      end

      due = host_queue.size() > 0 && host_queue[0].due == cycle;
      if (bus.host_rvalid !== due) begin
        score.check(0, $sformatf(
                    "host_rvalid %b, expected %b (cycle %0d)", bus.host_rvalid, due, cycle));
      end
      if (due) begin
        host = host_queue.pop_front();
        if (bus.host_rvalid === 1'b1) begin
          score.check(bus.host_rerr === host.rerr, $sformatf(
                      "host_rerr %b, expected %b", bus.host_rerr, host.rerr));
          for (int word = 0; word < 2; word++) begin
            if (host.data_ok[word]) begin
              reads_checked++;
              score.check(bus.host_rdata[32*word+:32] === host.data[32*word+:32], $sformatf(
                          "host row %0d word %0d: %h, expected %h",
                          host.row,
                          word,
                          bus.host_rdata[32*word+:32],
                          host.data[32*word+:32]
                          ));
            end
          end
        end
      end

      due = alarm_queue.size() > 0 && alarm_queue[0].due == cycle;
      if (bus.alarm_valid !== due) begin
        score.check(0, $sformatf(
                    "alarm_valid %b, expected %b (cycle %0d)", bus.alarm_valid, due, cycle));
      end
      if (due) begin
        expected_alarm = alarm_queue.pop_front();
        if (bus.alarm_valid === 1'b1) begin
          score.check(bus.alarm === expected_alarm.alarm, $sformatf(
                      "alarm %h, expected %h", bus.alarm, expected_alarm.alarm));
          score.check(bus.alarm_one === expected_alarm.one, $sformatf(
                      "alarm_one %b, expected %b", bus.alarm_one, expected_alarm.one));
        end
      end
    endfunction

    function bit engine_names_hb();
      if (wr_req && wr_bank == HB) return 1'b1;
      for (int port = 0; port < NUM_RD; port++)
      if (rd_req[port] && rd_bank[port] == HB) return 1'b1;
      return exp_clear_busy && clear_bank == HB;
    endfunction

    function void count_event(int errors, bit counted, ref bit double_error);
      double_error = 1'b0;
      if (!counted) return;
      if (errors == 1) exp_corr = saturate(exp_corr + 1);
      if (errors >= 2) begin
        exp_uncorr   = saturate(exp_uncorr + 1);
        double_error = 1'b1;
      end
    endfunction

    function longint saturate(longint value);
      longint limit = (longint'(1) << COUNT_W) - 1;
      return value > limit ? limit : value;
    endfunction

    // Model update for the requests of the current cycle
    function void apply(bit granted);
      read_expect_t  read;
      host_expect_t  host;
      alarm_expect_t expected_alarm;
      bit            double_error;
      bit            alarm_found;
      int            alarm_bank;
      int            alarm_word;
      int            alarm_row;
      bit            alarm_chain;
      bit     [ 1:0] array_chains;
      bit            other_port;
      int            errors;

      if (!rst_n) begin
        for (int port = 0; port < NUM_RD; port++) port_queue[port].delete();
        host_queue.delete();
        alarm_queue.delete();
        model.zero_all();
        exp_corr       = 0;
        exp_uncorr     = 0;
        exp_sweep_busy = 1'b1;
        sweep_left     = SWEEP_CYCLES;
        exp_clear_busy = 1'b0;
        last_write     = 1'b0;
        return;
      end

      if (!exp_sweep_busy) begin
        alarm_found = 1'b0;
        alarm_bank  = NUM_BANKS;
        alarm_word  = 0;
        alarm_row   = 0;
        alarm_chain = 1'b0;
        array_chains = 2'b00;
        other_port = 1'b0;
        for (int port = 0; port < NUM_RD; port++) begin
          if (rd_req[port]) begin
            read.due  = cycle + longint'(LAT);
            read.side = rd_side[port];
            read.bank = rd_bank[port];
            read.row  = rd_row[port];
            read.data = model.read(rd_bank[port], rd_row[port]);
            for (int word = 0; word < 2; word++) begin
              errors = model.errors(rd_bank[port], rd_row[port], word);
              read.data_ok[word] = errors < 2;
              count_event(errors, rd_side[port][word], double_error);
              if (double_error && (!alarm_found || rd_bank[port] < alarm_bank)) begin
                alarm_found = 1'b1;
                alarm_bank  = rd_bank[port];
                alarm_word  = word;
                alarm_row   = rd_row[port];
                alarm_chain = rd_side[port][`LKB_SIDE_CHAIN];
              end
              if (double_error && port <= `LKB_RD_ARR_N)
                array_chains[rd_side[port][`LKB_SIDE_CHAIN]] = 1'b1;
              else if (double_error) other_port = 1'b1;
            end
            port_queue[port].push_back(read);
          end
        end

        if (alarm_found) begin
          expected_alarm.due = cycle + longint'(ALARM_LAT);
          expected_alarm.alarm = '0;
          expected_alarm.alarm[`LKB_AL_SRC] = `LKB_ASRC_ECC;
          expected_alarm.alarm[`LKB_AL_CHAIN] = alarm_chain;
          expected_alarm.alarm[14:12] = 3'(alarm_bank);
          expected_alarm.alarm[11:0] = 12'(alarm_row * 2 + alarm_word);
          expected_alarm.one = !other_port && (array_chains == 2'b01 || array_chains == 2'b10);
          alarm_queue.push_back(expected_alarm);
        end

        if (granted && !host_we) begin
          host.due  = cycle + longint'(LAT);
          host.row  = host_row;
          host.data = model.read(HB, host_row);
          host.rerr = 1'b0;
          for (int word = 0; word < 2; word++) begin
            errors = model.errors(HB, host_row, word);
            host.data_ok[word] = errors < 2;
            count_event(errors, 1'b1, double_error);
            if (double_error) host.rerr = 1'b1;
          end
          host_queue.push_back(host);
        end
        if (granted && host_we) model.write(HB, host_row, 2'b11, host_wdata);

        if (wr_req) model.write(wr_bank, wr_row, wr_side[1:0], wr_data);
        last_write      = wr_req;
        last_write_bank = wr_bank;
        last_write_row  = wr_row;

        if (clr_req && clr_rows > 0 && !sweep_req) begin
          for (int offset = 0; offset < clr_rows; offset++) begin
            model.write(clr_bank, (clr_row + offset) % ROWS, 2'b11, '0);
          end
        end

        if (sweep_req) model.zero_all();
      end

      // State of the next cycle
      if (exp_sweep_busy) begin
        sweep_left--;
        exp_sweep_busy = sweep_left > 0;
        exp_clear_busy = 1'b0;
      end else if (sweep_req) begin
        exp_sweep_busy = 1'b1;
        sweep_left     = SWEEP_CYCLES;
        exp_clear_busy = 1'b0;
      end else if (clr_req) begin
        exp_clear_busy = clr_rows > 0;
        clear_bank     = clr_bank;
        clear_left     = clr_rows;
      end else if (exp_clear_busy) begin
        clear_left--;
        exp_clear_busy = clear_left > 0;
      end
    endfunction

    // One clock cycle: check, drive, check the grant, update the model
    task step();
      bit expected_gnt;
      @(negedge bus.clk);
      cycle++;
      if (armed) check_outputs();
      if (traffic && rst_n) generate_traffic();
      drive();
      #1;
      expected_gnt = host_req && rst_n && !exp_sweep_busy && !sweep_req && !engine_names_hb();
      if (armed || !rst_n) begin
        score.check(bus.host_gnt === expected_gnt, $sformatf(
                    "host_gnt %b, expected %b (cycle %0d)", bus.host_gnt, expected_gnt, cycle));
        if (host_req && expected_gnt) host_grants++;
        if (host_req && !expected_gnt) host_denials++;
      end
      apply(expected_gnt);
      if (!rst_n) armed = 1'b1;
      clear_requests();
    endtask

    task run(int cycles);
      repeat (cycles) step();
    endtask

    // Idle until every expected result has come back and the counters settled
    task drain();
      bit busy;
      traffic = 1'b0;
      do begin
        step();
        busy = alarm_queue.size() > 0 || host_queue.size() > 0;
        for (int port = 0; port < NUM_RD; port++) if (port_queue[port].size() > 0) busy = 1'b1;
      end while (busy);
      run(SETTLE);
    endtask

    function void check_counters(string where);
      score.check(longint'(bus.ecc_corr_count) == exp_corr, $sformatf(
                  "%s: ecc_corr_count %0d, expected %0d", where, bus.ecc_corr_count, exp_corr));
      score.check(longint'(bus.ecc_uncorr_count) == exp_uncorr, $sformatf(
                  "%s: ecc_uncorr_count %0d, expected %0d", where, bus.ecc_uncorr_count, exp_uncorr
                  ));
    endfunction

    task wait_sweep();
      while (exp_sweep_busy) step();
    endtask

    // Directed accesses, one cycle each
    task read_row(int port, int bank, int row, logic [1:0] mask = 2'b11, bit chain = 1'b0);
      rd_req[port] = 1'b1;
      rd_bank[port] = bank;
      rd_row[port] = row;
      rd_side[port] = side_t'($urandom);
      rd_side[port][1:0] = mask;
      rd_side[port][`LKB_SIDE_CHAIN] = chain;
      step();
    endtask

    task write_row(int bank, int row, row_t value, logic [1:0] mask = 2'b11);
      wr_req = 1'b1;
      wr_bank = bank;
      wr_row = row;
      wr_data = value;
      wr_side = side_t'($urandom);
      wr_side[1:0] = mask;
      step();
    endtask

    task host_access(bit write, int row, row_t value = '0);
      host_req   = 1'b1;
      host_we    = write;
      host_row   = row;
      host_wdata = value;
      step();
    endtask
  endclass

endpackage
