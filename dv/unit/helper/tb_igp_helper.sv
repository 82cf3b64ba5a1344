// Helper-data manager unit testbench

module tb_igp_helper;
  import igp_pkg::*;

  localparam logic [31:0] BASE = 32'h2000_04c0;
  localparam int unsigned LONG_BEATS = 16;
  localparam int unsigned BURSTS = (REC_WORDS + LONG_BEATS - 1) / LONG_BEATS;
  localparam int unsigned SHORT_BEATS = REC_WORDS - (BURSTS - 1) * LONG_BEATS;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // SHA3-256 as the Keccak unit runs it
  localparam int unsigned RATE_LANES = 17;
  localparam int unsigned DIGEST_BLOCKS = (REC_ROWS + RATE_LANES) / RATE_LANES;
  localparam int unsigned PERMUTE_CYCLES = 144;

  // Level-1 feed of a window: twelve reads after the start, then the five reads of one
  // block every 24 cycles
  localparam int unsigned FEED_PREFIX = 12;
  localparam int unsigned FEED_FIRST = 32;
  localparam int unsigned FEED_PERIOD = 24;
  localparam int unsigned FEED_READS = 5;
  localparam int unsigned FEED_BURSTS = 45;

  localparam logic [1:0] IDLE = 2'b00;
  localparam logic [1:0] BUSY = 2'b01;
  localparam logic [1:0] NONSEQ = 2'b10;
  localparam logic [1:0] SEQ = 2'b11;

  // Environment timing
  typedef enum int unsigned {
    ALWAYS = 0,
    RANDOM = 1,
    TIMED  = 2
  } timing_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  config_t cfg;
  logic clear = 1'b0;
  logic start = 1'b0;
  helper_op_e op = HLP_HEADER;
  logic busy;
  logic done;
  unit_status_e status;
  code_e tag_code;
  logic [TAG_W-1:0] tag = '0;
  logic ram_req;
  logic ram_we;
  logic [WRAM_ADDR_W-1:0] ram_addr;
  logic [WRAM_DATA_W-1:0] ram_wdata;
  logic [WRAM_DATA_W-1:0] ram_wmask;
  logic ram_gnt;
  logic [WRAM_DATA_W-1:0] ram_rdata;
  logic lane_valid;
  logic [LANE_W-1:0] lane;
  logic lane_last;
  logic lane_ready;
  logic [31:0] haddr;
  logic [1:0] htrans;
  logic hwrite;
  logic [2:0] hsize;
  logic [2:0] hburst;
  logic [3:0] hprot;
  logic hmastlock;
  logic [31:0] hwdata;
  logic [31:0] hrdata;
  logic hready;
  logic hresp;
  logic recov_bus;
  logic fsm_err;

  igp_helper dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_clear     (clear),
      .i_start     (start),
      .i_op        (op),
      .o_busy      (busy),
      .o_done      (done),
      .o_status    (status),
      .o_tag_code  (tag_code),
      .i_tag       (tag),
      .o_ram_req   (ram_req),
      .o_ram_we    (ram_we),
      .o_ram_addr  (ram_addr),
      .o_ram_wdata (ram_wdata),
      .o_ram_wmask (ram_wmask),
      .i_ram_gnt   (ram_gnt),
      .i_ram_rdata (ram_rdata),
      .o_lane_valid(lane_valid),
      .o_lane      (lane),
      .o_lane_last (lane_last),
      .i_lane_ready(lane_ready),
      .o_haddr     (haddr),
      .o_htrans    (htrans),
      .o_hwrite    (hwrite),
      .o_hsize     (hsize),
      .o_hburst    (hburst),
      .o_hprot     (hprot),
      .o_hmastlock (hmastlock),
      .o_hwdata    (hwdata),
      .i_hrdata    (hrdata),
      .i_hready    (hready),
      .i_hresp     (hresp),
      .o_recov_bus (recov_bus),
      .o_fsm_err   (fsm_err)
  );

  // Vectors from the Python model
  logic [31:0] rec_a[REC_WORDS];
  logic [31:0] rec_b[REC_WORDS];
  logic [31:0] rec_c[REC_WORDS];
  logic [31:0] rec_p[REC_WORDS];
  logic [31:0] rec_ro[REC_WORDS];
  logic [31:0] store_a[REC_WORDS];
  logic [WRAM_DATA_W-1:0] lanes_a[REC_ROWS];
  logic [WRAM_DATA_W-1:0] lanes_c[REC_ROWS];
  logic [WRAM_DATA_W-1:0] lanes_p[REC_ROWS];
  logic [WRAM_DATA_W-1:0] lanes_ro[REC_ROWS];
  logic [KEY_W-1:0] digests[5];
  logic [31:0] foreign_headers[3];
  logic [TAG_W-1:0] tags[3];

  // Digest index of each record, and of the empty message
  localparam int unsigned DIGEST_A = 0;
  localparam int unsigned DIGEST_C = 1;
  localparam int unsigned DIGEST_P = 2;
  localparam int unsigned DIGEST_RO = 3;
  localparam int unsigned DIGEST_EMPTY = 4;

  // Tag bits in row 0 (high half), rows 1 to 3, and the last tag bit
  localparam int unsigned TAG_FLIP_BITS[6] = '{0, 31, 32, 100, 160, TAG_W - 1};
  logic [WRAM_DATA_W-1:0] ram_init[WRAM_ROWS];

  logic [31:0] nvm[REC_WORDS];
  logic [31:0] store_expect[REC_WORDS];
  logic [WRAM_DATA_W-1:0] ram[WRAM_ROWS];
  logic [WRAM_DATA_W-1:0] lane_expect[REC_ROWS];

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned monitor_checks = 0;
  int unsigned monitor_errors = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Cycles since the last start, 1 in the cycle after it
  int unsigned op_time = 0;

  always @(posedge clk) begin
    op_time <= (start && !clear) ? 1 : op_time + 1;
  end

  // Keccak-f[1600] and SHA3-256 padding, to reduce the lane stream to its digest
  typedef logic [24:0][63:0] sponge_t;

  localparam logic [63:0] ROUND_CONSTANT[24] = '{
      64'h0000000000000001, 64'h0000000000008082, 64'h800000000000808a, 64'h8000000080008000,
      64'h000000000000808b, 64'h0000000080000001, 64'h8000000080008081, 64'h8000000000008009,
      64'h000000000000008a, 64'h0000000000000088, 64'h0000000080008009, 64'h000000008000000a,
      64'h000000008000808b, 64'h800000000000008b, 64'h8000000000008089, 64'h8000000000008003,
      64'h8000000000008002, 64'h8000000000000080, 64'h000000000000800a, 64'h800000008000000a,
      64'h8000000080008081, 64'h8000000000008080, 64'h0000000080000001, 64'h8000000080008008
  };

  // Rotation of lane x + 5y
  localparam int unsigned ROTATION[25] = '{
      0, 1, 62, 28, 27,
      36, 44, 6, 55, 20,
      3, 10, 43, 25, 39,
      41, 45, 15, 21, 8,
      18, 2, 61, 56, 14
  };

  function automatic logic [63:0] rotate(logic [63:0] value, int unsigned amount);
    return (amount == 0) ? value : ((value << amount) | (value >> (64 - amount)));
  endfunction

  function automatic sponge_t keccak_f(sponge_t state);
    sponge_t moved;
    logic [4:0][63:0] column;
    for (int round = 0; round < 24; round++) begin
      // Theta
      for (int x = 0; x < 5; x++) begin
        column[x] = state[x] ^ state[x+5] ^ state[x+10] ^ state[x+15] ^ state[x+20];
      end
      for (int lane_index = 0; lane_index < 25; lane_index++) begin
        state[lane_index] ^= column[(lane_index+4)%5] ^ rotate(column[(lane_index+1)%5], 1);
      end

      // Rho and pi
      for (int x = 0; x < 5; x++) begin
        for (int y = 0; y < 5; y++) begin
          moved[y+5*((2*x+3*y)%5)] = rotate(state[x+5*y], ROTATION[x+5*y]);
        end
      end

      // Chi and iota
      for (int x = 0; x < 5; x++) begin
        for (int y = 0; y < 5; y++) begin
          state[x+5*y] = moved[x+5*y] ^ (~moved[(x+1)%5+5*y] & moved[(x+2)%5+5*y]);
        end
      end
      state[0] ^= ROUND_CONSTANT[round];
    end
    return state;
  endfunction

  // Pad after a message of whole lanes, the last block holding the given number of them
  function automatic logic [KEY_W-1:0] sha3_finish(sponge_t state, int unsigned lanes_in_block);
    state[lanes_in_block] ^= 64'h06;
    state[RATE_LANES-1] ^= 64'h80 << 56;
    state = keccak_f(state);
    return {state[3], state[2], state[1], state[0]};
  endfunction

  // Work RAM with grants held back like the encoder feed would
  timing_e grant_mode = ALWAYS;
  logic grant_allow;
  logic feed_busy;
  int unsigned ram_writes = 0;
  logic random_grant = 1'b1;

  always @(posedge clk) begin
    random_grant <= ($urandom_range(2) != 0);
  end

  always_comb begin
    feed_busy = (op_time >= 1) && (op_time <= FEED_PREFIX);
    if ((op_time >= FEED_FIRST) && (op_time < FEED_FIRST + FEED_BURSTS * FEED_PERIOD)) begin
      feed_busy = ((op_time - FEED_FIRST) % FEED_PERIOD) < FEED_READS;
    end
    unique case (grant_mode)
      RANDOM:  grant_allow = random_grant;
      TIMED:   grant_allow = !feed_busy;
      default: grant_allow = 1'b1;
    endcase
  end

  assign ram_gnt = ram_req && grant_allow;

  always @(posedge clk) begin
    ram_rdata <= 'x;
    if (rst_n && ram_gnt) begin
      monitor_checks <= monitor_checks + 1;
      if (int'(ram_addr) >= REC_ROWS) begin
        $error("work RAM access at row %0d outside the record", ram_addr);
        monitor_errors <= monitor_errors + 1;
      end
      if (ram_we) begin
        ram[ram_addr] <= (ram[ram_addr] & ~ram_wmask) | (ram_wdata & ram_wmask);
        ram_writes <= ram_writes + 1;
      end else begin
        ram_rdata <= ram[ram_addr];
      end
    end
  end

  // Keccak side of the digest: the lanes checked one by one and absorbed
  timing_e lane_mode = ALWAYS;
  int unsigned lane_count = 0;
  int unsigned rate_count = 0;
  int unsigned permute_timer = 0;
  int unsigned blocks_absorbed = 0;
  int unsigned first_lane_time = 0;
  int unsigned last_lane_time = 0;
  logic random_lane = 1'b1;
  sponge_t sponge = '0;
  logic [KEY_W-1:0] digest_seen = '0;
  logic digest_valid = 1'b0;

  always @(posedge clk) begin
    random_lane <= ($urandom_range(3) != 0);
  end

  assign lane_ready = (lane_mode == RANDOM) ? random_lane : (permute_timer == 0);

  always @(posedge clk) begin
    sponge_t absorbed;
    if (permute_timer != 0) begin
      permute_timer <= permute_timer - 1;
    end
    if (start && !clear) begin
      lane_count <= 0;
      rate_count <= 0;
      blocks_absorbed <= 0;
      sponge <= '0;
      digest_valid <= 1'b0;
    end else if (rst_n && lane_valid && lane_ready) begin
      if (lane_count == 0) begin
        first_lane_time <= op_time;
      end
      if (lane_count >= REC_ROWS) begin
        $error("lane %0d beyond the record", lane_count);
        monitor_errors <= monitor_errors + 1;
      end else if (lane !== lane_expect[lane_count]) begin
        $error("lane %0d: %h, expected %h", lane_count, lane, lane_expect[lane_count]);
        monitor_errors <= monitor_errors + 1;
      end
      if (lane_last != (lane_count == REC_ROWS - 1)) begin
        $error("lane %0d: last flag %0b", lane_count, lane_last);
        monitor_errors <= monitor_errors + 1;
      end
      monitor_checks <= monitor_checks + 1;
      lane_count <= lane_count + 1;

      // Absorb, permute after a full block, pad and squeeze after the last lane
      absorbed = sponge;
      absorbed[rate_count] ^= lane;
      if (rate_count == RATE_LANES - 1) begin
        absorbed = keccak_f(absorbed);
        blocks_absorbed <= blocks_absorbed + 1;
        rate_count <= 0;
        permute_timer <= (lane_mode == TIMED) ? PERMUTE_CYCLES : 0;
      end else begin
        rate_count <= rate_count + 1;
      end
      if (lane_last) begin
        last_lane_time <= op_time;
        digest_seen <= sha3_finish(absorbed, (rate_count == RATE_LANES - 1) ? 0 : rate_count + 1);
        blocks_absorbed <= blocks_absorbed + 1 + ((rate_count == RATE_LANES - 1) ? 1 : 0);
        digest_valid <= 1'b1;
      end
      sponge <= absorbed;
    end
  end

  // NVM subordinate with wait states and two-cycle ERROR responses
  int unsigned wait_max = 0;
  int unsigned errors_left[BURSTS];
  int unsigned error_beat[BURSTS];
  logic store_drain = 1'b0;
  logic dp_valid = 1'b0;
  logic [31:0] dp_addr = '0;
  logic dp_write = 1'b0;
  int unsigned dp_wait = 0;
  int unsigned dp_error = 0;
  logic dp_drain = 1'b0;

  logic [31:0] bus_noise = 32'h5a5a_a5a5;
  logic read_beat;

  // Drive changing garbage on HRDATA outside completed read data phases
  always @(posedge clk) begin
    bus_noise <= $urandom() | 32'h1;
  end

  assign hready = !dp_valid || ((dp_wait == 0) && (dp_error != 1));
  assign hresp = dp_valid && (dp_wait == 0) && (dp_error != 0);
  assign read_beat = dp_valid && !dp_write && hready && !hresp;
  assign hrdata = read_beat ? nvm[(dp_addr-BASE)>>2] : bus_noise;

  function automatic int unsigned burst_of(logic [31:0] addr);
    return (addr - BASE) >> 6;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_valid <= 1'b0;
      dp_wait  <= 0;
      dp_error <= 0;
    end else if (hready) begin
      // Complete the data phase
      if (dp_valid && (dp_error == 0) && dp_write) begin
        nvm[(dp_addr-BASE)>>2] <= hwdata;
        monitor_checks <= monitor_checks + 1;
        if (dp_drain && (hwdata !== '0)) begin
          $error("write after clear at %h carries %h", dp_addr, hwdata);
          monitor_errors <= monitor_errors + 1;
        end
        if (!dp_drain && (hwdata !== store_expect[(dp_addr-BASE)>>2])) begin
          $error("write at %h carries %h, expected %h", dp_addr, hwdata,
                 store_expect[(dp_addr-BASE)>>2]);
          monitor_errors <= monitor_errors + 1;
        end
      end

      // Take the next address phase
      dp_valid <= htrans[1];
      dp_addr  <= haddr;
      dp_write <= hwrite;
      dp_drain <= store_drain;
      dp_wait  <= $urandom_range(wait_max);
      dp_error <= 0;
      if (htrans[1] && (haddr >= BASE) && (haddr < BASE + 4 * REC_WORDS)) begin
        if ((errors_left[burst_of(
                haddr
            )] != 0) && (haddr[5:2] == error_beat[burst_of(
                haddr
            )][3:0])) begin
          dp_error <= 1;
          errors_left[burst_of(haddr)] <= errors_left[burst_of(haddr)] - 1;
          error_beat[burst_of(haddr)] <= (error_beat[burst_of(haddr)] + 5) % 8;
        end
      end
    end else if (dp_wait != 0) begin
      dp_wait <= dp_wait - 1;
    end else if (dp_error == 1) begin
      dp_error <= 2;
    end
  end

  // AHB-Lite rules at the manager's outputs
  logic [1:0] prev_htrans = IDLE;
  logic [31:0] prev_haddr = '0;
  logic [2:0] prev_hburst = '0;
  logic prev_hwrite = 1'b0;
  logic prev_hready = 1'b1;
  logic prev_error_first = 1'b0;
  logic prev_rst_n = 1'b1;
  int unsigned burst_beats = 0;
  int unsigned burst_length = 0;
  int last_burst = -1;
  logic burst_open = 1'b0;
  logic burst_errored = 1'b0;
  int unsigned nonseq_count = 0;

  // Bursts completed since the last start, by type, and the next one expected
  int unsigned long_bursts_done = 0;
  int unsigned short_bursts_done = 0;
  int unsigned next_burst_done = 0;

  always @(posedge clk) begin
    int unsigned beats;
    prev_rst_n <= rst_n;
    if (start && !clear) begin
      long_bursts_done  <= 0;
      short_bursts_done <= 0;
      next_burst_done   <= 0;
    end
    if (!rst_n) begin
      if (!prev_rst_n && (htrans != IDLE)) begin
        $error("bus not IDLE in reset");
        monitor_errors <= monitor_errors + 1;
      end
      burst_open <= 1'b0;
      last_burst <= -1;
    end else begin
      if (htrans == BUSY) begin
        $error("BUSY transfer");
        monitor_errors <= monitor_errors + 1;
      end
      if (htrans != IDLE) begin
        if (hsize != 3'b010 || hprot != 4'b0011 || hmastlock || haddr[1:0] != 2'b00 ||
            haddr < BASE || haddr >= BASE + 4 * REC_WORDS) begin
          $error("bad transfer at %h: size %b prot %b lock %b", haddr, hsize, hprot, hmastlock);
          monitor_errors <= monitor_errors + 1;
        end
      end

      // Address and control hold in wait states, IDLE after an ERROR's first cycle
      if (prev_error_first) begin
        if (htrans != IDLE) begin
          $error("no IDLE in the second cycle of an ERROR response");
          monitor_errors <= monitor_errors + 1;
        end
      end else if ((prev_htrans != IDLE) && !prev_hready) begin
        if (htrans != prev_htrans || haddr != prev_haddr || hburst != prev_hburst ||
            hwrite != prev_hwrite) begin
          $error("address phase changed while HREADY was low");
          monitor_errors <= monitor_errors + 1;
        end
      end

      // Bursts open after IDLE, in order, at the right length
      beats = burst_beats;
      if (htrans == NONSEQ && !((prev_htrans != IDLE) && !prev_hready)) begin
        nonseq_count <= nonseq_count + 1;
        if (prev_htrans != IDLE) begin
          $error("burst at %h not preceded by IDLE", haddr);
          monitor_errors <= monitor_errors + 1;
        end
        if (haddr[5:0] != 6'd0 || hburst != ((burst_of(
                haddr
            ) == BURSTS - 1) ? 3'b101 : 3'b111)) begin
          $error("burst at %h with HBURST %b", haddr, hburst);
          monitor_errors <= monitor_errors + 1;
        end
        if (!((burst_of(
                haddr
            ) == last_burst + 1) || (burst_errored && burst_of(
                haddr
            ) == last_burst) || (burst_of(
                haddr
            ) == 0))) begin
          $error("burst %0d after burst %0d", burst_of(haddr), last_burst);
          monitor_errors <= monitor_errors + 1;
        end
        last_burst <= burst_of(haddr);
        burst_length <= (burst_of(haddr) == BURSTS - 1) ? SHORT_BEATS : LONG_BEATS;
        burst_open <= 1'b1;
        burst_errored <= 1'b0;
        beats = 0;
      end
      if (htrans == SEQ) begin
        if ((prev_htrans != IDLE) && prev_hready && haddr != prev_haddr + 4) begin
          $error("SEQ at %h after %h", haddr, prev_haddr);
          monitor_errors <= monitor_errors + 1;
        end
        if (haddr[9:0] == 10'd0) begin
          $error("burst crosses a 1 KB boundary at %h", haddr);
          monitor_errors <= monitor_errors + 1;
        end
      end
      if (hresp && !hready) begin
        burst_errored <= 1'b1;
      end
      if (htrans != IDLE && hready) begin
        beats++;
      end
      burst_beats <= beats;

      // An IDLE taken by the bus closes the burst, complete unless an ERROR cut it
      if (htrans == IDLE && hready && burst_open) begin
        if (!burst_errored && !hresp && burst_beats != burst_length) begin
          $error("burst %0d ended after %0d of %0d beats", last_burst, burst_beats, burst_length);
          monitor_errors <= monitor_errors + 1;
        end

        // Count a complete burst, which must be the next one of the record
        if (!burst_errored && !hresp && !store_drain) begin
          if (last_burst != int'(next_burst_done)) begin
            $error("burst %0d completed, expected burst %0d", last_burst, next_burst_done);
            monitor_errors <= monitor_errors + 1;
          end
          next_burst_done <= next_burst_done + 1;
          if (burst_length == LONG_BEATS) begin
            long_bursts_done <= long_bursts_done + 1;
          end else begin
            short_bursts_done <= short_bursts_done + 1;
          end
        end
        burst_open <= 1'b0;
      end
      monitor_checks <= monitor_checks + 1;
    end
    prev_htrans <= htrans;
    prev_haddr <= haddr;
    prev_hburst <= hburst;
    prev_hwrite <= hwrite;
    prev_hready <= hready;
    prev_error_first <= rst_n && hresp && !hready;
  end

  // Work RAM writes: none outside an operation, and in a fetch one row per completed read
  // of its high word, carrying the NVM words
  logic op_open = 1'b0;
  logic fetch_open = 1'b0;
  int unsigned row_ready[REC_ROWS];
  int unsigned row_writes[REC_ROWS];

  always @(posedge clk) begin
    int unsigned word;
    if (!rst_n || clear) begin
      op_open <= 1'b0;
      fetch_open <= 1'b0;
    end else if (start) begin
      op_open <= 1'b1;
      fetch_open <= (op == HLP_FETCH);
    end else if (done) begin
      op_open <= 1'b0;
      fetch_open <= 1'b0;
    end

    if (!rst_n || (start && !clear)) begin
      for (int row = 0; row < REC_ROWS; row++) begin
        row_ready[row]  = 0;
        row_writes[row] = 0;
      end
    end else begin
      // Count completed reads of each row's high word
      word = (dp_addr - BASE) >> 2;
      if (fetch_open && !clear && read_beat && word[0] && (word < REC_WORDS)) begin
        row_ready[word>>1]++;
      end

      if (ram_gnt && ram_we) begin
        monitor_checks <= monitor_checks + 1;
        if (!op_open) begin
          $error("work RAM write at row %0d outside an operation", ram_addr);
          monitor_errors <= monitor_errors + 1;
        end else if (fetch_open) begin
          if (int'(ram_addr) >= REC_ROWS) begin
            $error("fetch writes row %0d beyond the record", ram_addr);
            monitor_errors <= monitor_errors + 1;
          end else if (row_ready[ram_addr] == 0) begin
            $error("fetch writes row %0d before its words completed on the bus", ram_addr);
            monitor_errors <= monitor_errors + 1;
          end else begin
            row_ready[ram_addr]--;
            row_writes[ram_addr]++;
            if ((ram_wmask !== '1) || (ram_wdata !== {nvm[2*ram_addr+1], nvm[2*ram_addr]})) begin
              $error("fetch writes row %0d as %h mask %h, expected %h", ram_addr, ram_wdata,
                     ram_wmask, {nvm[2*ram_addr+1], nvm[2*ram_addr]});
              monitor_errors <= monitor_errors + 1;
            end
          end
        end
      end

      // Check that every completed row reached the work RAM by the end of the fetch
      if (fetch_open && done) begin
        for (int row = 0; row < REC_ROWS; row++) begin
          if (row_ready[row] != 0) begin
            $error("fetch done with row %0d read but not written", row);
            monitor_errors <= monitor_errors + 1;
          end
        end
        monitor_checks <= monitor_checks + 1;
      end
    end
  end

  // Done, status and alert pulses
  int unsigned recov_count = 0;
  always @(posedge clk) begin
    if (rst_n && recov_bus) begin
      recov_count <= recov_count + 1;
    end
    if (rst_n && fsm_err) begin
      $error("helper state is not one-hot");
      monitor_errors <= monitor_errors + 1;
    end
  end

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic check(string what, logic ok);
    checks++;
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  task automatic start_op(helper_op_e which);
    op <= which;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  // Cycles counts from the start cycle to the done cycle
  task automatic finish_op(output unit_status_e result, output int unsigned cycles);
    while (!done) begin
      @(posedge clk);
    end
    result = status;
    cycles = op_time;
    @(posedge clk);
  endtask

  task automatic run_op(helper_op_e which, output unit_status_e result, output int unsigned cycles);
    start_op(which);
    finish_op(result, cycles);
  endtask

  // Every burst of the record completed once, in order: 18 INCR16 and one INCR8
  task automatic check_bursts(string what);
    check($sformatf("%s: %0d INCR16 and %0d INCR8 bursts", what, long_bursts_done,
                    short_bursts_done),
          (long_bursts_done == BURSTS - 1) && (short_bursts_done == 1) &&
          (next_burst_done == BURSTS));
  endtask

  // A digest run gives every lane, in nine blocks, and the model's digest
  task automatic run_digest(string what, int unsigned digest_index, output int unsigned cycles);
    unit_status_e digest_status;
    run_op(HLP_DIGEST, digest_status, cycles);
    check($sformatf("%s: status", what), digest_status == UNIT_OK);
    check($sformatf("%s: %0d lanes in %0d blocks", what, lane_count, blocks_absorbed),
          (lane_count == REC_ROWS) && (blocks_absorbed == DIGEST_BLOCKS));
    check($sformatf("%s: digest %h, expected %h", what, digest_seen, digests[digest_index]),
          digest_valid && (digest_seen === digests[digest_index]));
  endtask

  task automatic set_errors(int unsigned burst, int unsigned count);
    errors_left[burst] = count;
    error_beat[burst]  = burst % 8;
  endtask

  task automatic clear_errors();
    for (int b = 0; b < BURSTS; b++) begin
      errors_left[b] = 0;
    end
  endtask

  task automatic check_ram_record(string what, ref logic [31:0] words[REC_WORDS]);
    int unsigned bad = 0;
    for (int row = 0; row < REC_ROWS; row++) begin
      if (ram[row] !== {words[2*row+1], words[2*row]}) begin
        if (bad < 4) begin
          $error("%s: row %0d is %h, expected %h", what, row, ram[row], {words[2*row+1],
                                                                         words[2*row]});
        end
        bad++;
      end
    end
    check(what, bad == 0);
  endtask

  task automatic check_row_writes(string what, int unsigned most);
    int unsigned bad = 0;
    for (int row = 0; row < REC_ROWS; row++) begin
      if ((row_writes[row] == 0) || (row_writes[row] > most)) begin
        if (bad < 4) begin
          $error("%s: row %0d written %0d times", what, row, row_writes[row]);
        end
        bad++;
      end
    end
    check(what, bad == 0);
  endtask

  task automatic load_ram(ref logic [31:0] words[REC_WORDS]);
    for (int row = 0; row < REC_ROWS; row++) begin
      ram[row] = {words[2*row+1], words[2*row]};
    end
  endtask

  task automatic pulse_clear();
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
  endtask

  unit_status_e result;
  int unsigned  cycles;
  int unsigned  timed_cycles;
  int unsigned  timed_window_cycles;
  int unsigned  timed_first_lane;
  int unsigned  timed_last_lane;
  int unsigned  match_cycles;
  int unsigned  writes_at_clear;
  int unsigned  bursts_at_clear;
  int unsigned  alerts_before;

  initial begin
    $readmemh("rec_a.hex", rec_a);
    $readmemh("rec_b.hex", rec_b);
    $readmemh("rec_c.hex", rec_c);
    $readmemh("rec_p.hex", rec_p);
    $readmemh("rec_ro.hex", rec_ro);
    $readmemh("store_a.hex", store_a);
    $readmemh("lanes_a.hex", lanes_a);
    $readmemh("lanes_c.hex", lanes_c);
    $readmemh("lanes_p.hex", lanes_p);
    $readmemh("lanes_ro.hex", lanes_ro);
    $readmemh("digests.hex", digests);
    $readmemh("headers.hex", foreign_headers);
    $readmemh("tags.hex", tags);
    $readmemh("ram_init.hex", ram_init);
    ram = ram_init;
    nvm = rec_a;
    store_expect = store_a;
    clear_errors();
    cfg = '0;
    cfg.nvm_base = BASE[31:6];
    cfg.bus_retry = 4'd3;

    // The reference permutation against the model's digest of the empty message
    $display("reference SHA3-256 of the empty message");
    check("reference SHA3-256", sha3_finish('0, 0) === digests[DIGEST_EMPTY]);
    do_reset();

    // Fetch with wait states
    $display("fetch record A with wait states");
    wait_max = 2;
    run_op(HLP_FETCH, result, cycles);
    check("fetch status", result == UNIT_OK);
    check_ram_record("fetched record", rec_a);
    check_row_writes("each row written once", 1);
    check_bursts("fetch");
    $display("  %0d cycles", cycles);

    // Digest while the feed takes RAM cycles and the Keccak unit stalls
    $display("digest with random grants and lane stalls");
    lane_expect = lanes_a;
    grant_mode  = RANDOM;
    lane_mode   = RANDOM;
    run_digest("digest A, random timing", DIGEST_A, cycles);

    // The level-1 feed and the Keccak unit's timing give one digest length for any record
    $display("digest in window timing against the record contents");
    grant_mode = TIMED;
    lane_mode  = TIMED;
    run_digest("digest A", DIGEST_A, timed_cycles);
    timed_window_cycles = timed_cycles;
    timed_first_lane = first_lane_time;
    timed_last_lane  = last_lane_time;
    $display("  first lane S + %0d, last lane S + %0d, done S + %0d", first_lane_time,
             last_lane_time, timed_cycles);
    load_ram(rec_c);
    lane_expect = lanes_c;
    run_digest("digest C", DIGEST_C, cycles);
    check("digest of record C in the same time", (cycles == timed_cycles) &&
          (first_lane_time == timed_first_lane) && (last_lane_time == timed_last_lane));
    $display("  %0d and %0d cycles", timed_cycles, cycles);

    // Outside a window every read is granted
    $display("digest in enroll timing");
    grant_mode = ALWAYS;
    run_digest("digest C, every read granted", DIGEST_C, cycles);
    $display("  first lane S + %0d, last lane S + %0d, done S + %0d", first_lane_time,
             last_lane_time, cycles);
    timed_cycles = cycles;
    load_ram(rec_a);
    lane_expect = lanes_a;
    run_digest("digest A, every read granted", DIGEST_A, cycles);
    check("digest of record A in the same time", cycles == timed_cycles);
    lane_mode = ALWAYS;

    // A pad word that is not zero is fetched as it is and reaches the digest
    $display("fetch and digest of record P, with a pad word set");
    nvm = rec_p;
    run_op(HLP_FETCH, result, cycles);
    check("fetch status of record P", result == UNIT_OK);
    check_ram_record("fetched record P", rec_p);
    check("pad row of record P", ram[REC_ROWS-1] !== '0);
    lane_expect = lanes_p;
    grant_mode  = TIMED;
    lane_mode   = TIMED;
    run_digest("digest P", DIGEST_P, cycles);
    check("digest of record P in window timing", (cycles == timed_window_cycles) &&
          (first_lane_time == timed_first_lane) && (last_lane_time == timed_last_lane));
    check("digest of record P differs from record A", digests[DIGEST_P] !== digests[DIGEST_A]);
    grant_mode = ALWAYS;
    lane_mode  = ALWAYS;
    nvm = rec_a;
    load_ram(rec_a);
    lane_expect = lanes_a;

    // Tag check, matching and with one bit off, in equal time
    $display("tag check");
    check("tag code bad after reset", tag_code == CODE_BAD);
    tag <= tags[0];
    run_op(HLP_TAG_CHECK, result, match_cycles);
    check("matching tag", (tag_code == CODE_GOOD) && (result == UNIT_OK));
    repeat (5) @(posedge clk);
    check("tag code held", tag_code == CODE_GOOD);
    tag <= tags[1];
    run_op(HLP_TAG_CHECK, result, cycles);
    check("wrong tag", tag_code == CODE_BAD);
    check("tag check length", cycles == match_cycles);
    $display("  %0d and %0d cycles", match_cycles, cycles);

    // One bit off in each tag row, and in the first and last tag bits
    $display("tag check with one bit off in each row");
    foreach (TAG_FLIP_BITS[index]) begin
      logic [TAG_W-1:0] flipped;
      flipped = tags[0];
      flipped[TAG_FLIP_BITS[index]] = !flipped[TAG_FLIP_BITS[index]];
      tag <= flipped;
      run_op(HLP_TAG_CHECK, result, cycles);
      check($sformatf("tag bit %0d off", TAG_FLIP_BITS[index]), tag_code == CODE_BAD);
      check("tag check length with a bit off", cycles == match_cycles);
    end

    // The code stays bad from the start of a check until the check has its value
    $display("tag code while a check runs");
    tag <= tags[0];
    run_op(HLP_TAG_CHECK, result, cycles);
    check("tag code good before the next check", tag_code == CODE_GOOD);
    start_op(HLP_TAG_CHECK);
    @(posedge clk);
    while (!done) begin
      check("tag code bad before the check ends", tag_code == CODE_BAD);
      @(posedge clk);
    end
    check("tag code good at the done", tag_code == CODE_GOOD);
    @(posedge clk);

    // A fault in one compare gives a code that is neither good nor bad
    $display("tag check with one compare faulted");
    tag <= tags[0];
    force dut.tag_equal_r = 1'b0;
    run_op(HLP_TAG_CHECK, result, cycles);
    release dut.tag_equal_r;
    check("equality compare stuck low gives 2'b00", tag_code == code_e'(2'b00));
    force dut.tag_differ_r = 1'b1;
    run_op(HLP_TAG_CHECK, result, cycles);
    release dut.tag_differ_r;
    check("difference compare stuck high gives 2'b11", tag_code == code_e'(2'b11));
    tag <= tags[1];
    force dut.tag_differ_r = 1'b0;
    force dut.row_differ = 1'b0;
    run_op(HLP_TAG_CHECK, result, cycles);
    release dut.tag_differ_r;
    release dut.row_differ;
    check("difference compare stuck low on a wrong tag gives 2'b00", tag_code == code_e'(2'b00));

    pulse_clear();
    @(posedge clk);
    tag <= tags[0];
    run_op(HLP_TAG_CHECK, result, cycles);
    check("tag match after clear", tag_code == CODE_GOOD);
    pulse_clear();
    @(posedge clk);
    check("tag code bad after a clear", tag_code == CODE_BAD);

    // Errors within the retry limit
    $display("fetch with ERROR responses within the limit");
    for (int row = 0; row < REC_ROWS; row++) ram[row] = '0;
    set_errors(0, 3);
    set_errors(7, 1);
    set_errors(14, 2);
    set_errors(BURSTS - 1, 3);
    run_op(HLP_FETCH, result, cycles);
    check("fetch status with retries", result == UNIT_OK);
    check("no alert within the limit", recov_count == 0);
    check_ram_record("record after retries", rec_a);
    check_row_writes("every row written, at most once per attempt", 4);
    check_bursts("fetch with retries");

    // One more ERROR than the limit
    $display("fetch with ERROR responses over the limit");
    clear_errors();
    set_errors(12, 4);
    run_op(HLP_FETCH, result, cycles);
    check("bus error status", result == UNIT_BUS);
    check("one alert pulse", recov_count == 1);
    bursts_at_clear = nonseq_count;
    repeat (40) @(posedge clk);
    check("bus quiet after a bus error", nonseq_count == bursts_at_clear && !busy);

    $display("retry limit zero");
    clear_errors();
    cfg.bus_retry = 4'd0;
    set_errors(5, 1);
    run_op(HLP_FETCH, result, cycles);
    check("bus error with no retries", result == UNIT_BUS && recov_count == 2);
    cfg.bus_retry = 4'd3;
    clear_errors();

    // Wrong header
    $display("fetch record B with a bad header");
    nvm = rec_b;
    run_op(HLP_FETCH, result, cycles);
    check("header error status", result == UNIT_HEADER);
    check("no alert for the header", recov_count == 2);

    // Headers of another code or length, a release 1.x record's first
    foreach (foreign_headers[index]) begin
      $display("fetch with header %h", foreign_headers[index]);
      nvm = rec_a;
      nvm[0] = foreign_headers[index];
      run_op(HLP_FETCH, result, cycles);
      check($sformatf("header %h refused", foreign_headers[index]), result == UNIT_HEADER);
      check_bursts("fetch with a foreign header");
    end
    check("no alert for the foreign headers", recov_count == 2);
    nvm = rec_a;

    // The header must be that of the selected source
    $display("fetch against the header of each source");
    cfg.ro_source = 1'b1;
    run_op(HLP_FETCH, result, cycles);
    check("SRAM record with the RO source selected", result == UNIT_HEADER);
    nvm = rec_ro;
    for (int row = 0; row < REC_ROWS; row++) ram[row] = '0;
    run_op(HLP_FETCH, result, cycles);
    check("RO record with the RO source selected", result == UNIT_OK);
    check_ram_record("fetched RO record", rec_ro);
    lane_expect = lanes_ro;
    run_digest("digest of the RO record", DIGEST_RO, cycles);
    lane_expect = lanes_a;
    nvm = rec_b;
    run_op(HLP_FETCH, result, cycles);
    check("bad header with the RO source selected", result == UNIT_HEADER);
    cfg.ro_source = 1'b0;
    nvm = rec_ro;
    run_op(HLP_FETCH, result, cycles);
    check("RO record with the SRAM source selected", result == UNIT_HEADER);
    check("no alert for the source headers", recov_count == 2);
    nvm = rec_a;
    run_op(HLP_FETCH, result, cycles);
    check("SRAM record with the SRAM source selected", result == UNIT_OK);

    // Header rows of an RO enroll
    $display("header with the RO source selected");
    for (int row = 0; row < 4; row++) ram[row] = '1;
    cfg.ro_source = 1'b1;
    run_op(HLP_HEADER, result, cycles);
    cfg.ro_source = 1'b0;
    check("RO header status", result == UNIT_OK);
    for (int row = 0; row < 4; row++) begin
      check($sformatf("RO header row %0d", row), ram[row] === lanes_ro[row]);
    end

    // Enroll path: header, tag, store with retries
    $display("header, tag write and store");
    load_ram(rec_a);
    ram[0] = '1;
    ram[2] = '1;
    run_op(HLP_HEADER, result, cycles);
    for (int row = 0; row < 4; row++) begin
      check($sformatf("header row %0d", row), ram[row] === lanes_a[row]);
    end
    tag <= tags[2];
    run_op(HLP_TAG_WRITE, result, cycles);
    for (int row = 0; row < 4; row++) begin
      check($sformatf("tag row %0d", row), ram[row] === {store_a[2*row+1], store_a[2*row]});
    end
    for (int w = 0; w < REC_WORDS; w++) nvm[w] = '0;
    set_errors(0, 1);
    set_errors(3, 2);
    set_errors(BURSTS - 1, 3);
    wait_max = 3;
    run_op(HLP_STORE, result, cycles);
    check("store status", result == UNIT_OK);
    check_bursts("store with retries");
    begin
      int unsigned bad;
      bad = 0;
      for (int w = 0; w < REC_WORDS; w++) begin
        if (nvm[w] !== store_a[w]) bad++;
      end
      check("stored record", bad == 0);
    end
    clear_errors();

    // One more ERROR than the limit in a store
    $display("store with ERROR responses over the limit");
    load_ram(store_a);
    alerts_before = recov_count;
    set_errors(2, 4);
    run_op(HLP_STORE, result, cycles);
    check("store bus error status", result == UNIT_BUS);
    check("one alert pulse for the store", recov_count == alerts_before + 1);
    bursts_at_clear = nonseq_count;
    repeat (40) @(posedge clk);
    check("bus quiet after a store bus error", nonseq_count == bursts_at_clear && !busy);
    clear_errors();

    // Clear while an ERROR response runs: the burst is not restarted
    $display("clear during an ERROR response");
    alerts_before = recov_count;
    set_errors(4, 1);
    start_op(HLP_FETCH);
    while (!(hresp && !hready)) @(posedge clk);
    bursts_at_clear = nonseq_count;
    pulse_clear();
    while (busy) @(posedge clk);
    repeat (40) @(posedge clk);
    check("no restart after a clear in an ERROR response", nonseq_count == bursts_at_clear);
    check("no alert after a clear in an ERROR response", recov_count == alerts_before);
    check("idle after a clear in an ERROR response", !busy && !done && htrans == IDLE);
    clear_errors();

    // Clear in the middle of a fetch burst
    $display("clear during a fetch burst");
    for (int row = 0; row < REC_ROWS; row++) ram[row] = '0;
    start_op(HLP_FETCH);
    while (nonseq_count < bursts_at_clear + 1) @(posedge clk);
    repeat (60) @(posedge clk);
    while (!(htrans == SEQ)) @(posedge clk);
    writes_at_clear = ram_writes;
    bursts_at_clear = nonseq_count;
    pulse_clear();
    check("busy while the burst drains", busy);
    while (busy) @(posedge clk);
    repeat (40) @(posedge clk);
    check("no burst after clear", nonseq_count == bursts_at_clear);
    check("no RAM write after clear", ram_writes <= writes_at_clear + 1);
    check("idle after clear", !busy && !done && htrans == IDLE);

    // Clear in the middle of a store burst, the rest written as zero
    $display("clear during a store burst");
    load_ram(store_a);
    bursts_at_clear = nonseq_count;
    start_op(HLP_STORE);
    while (nonseq_count < bursts_at_clear + 3) @(posedge clk);
    repeat (3) @(posedge clk);
    while (!(htrans == SEQ && hready)) @(posedge clk);
    store_drain <= 1'b1;
    bursts_at_clear = nonseq_count;
    pulse_clear();
    while (busy) @(posedge clk);
    store_drain <= 1'b0;
    repeat (40) @(posedge clk);
    check("no store burst after clear", nonseq_count == bursts_at_clear);

    // A fetch after the clears
    $display("fetch after clear");
    nvm = rec_a;
    run_op(HLP_FETCH, result, cycles);
    check("fetch after clear", result == UNIT_OK);
    check_ram_record("record after clear", rec_a);
    check_bursts("fetch after clear");

    // Reset in the middle of a burst
    $display("reset during a burst");
    start_op(HLP_FETCH);
    repeat (100) @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    check("bus idle in reset", htrans == IDLE);
    rst_n <= 1'b1;
    @(posedge clk);
    run_op(HLP_FETCH, result, cycles);
    check("fetch after reset", result == UNIT_OK);
    check_ram_record("record after reset", rec_a);
    check_row_writes("each row written once after reset", 1);
    check_bursts("fetch after reset");

    checks += monitor_checks;
    errors += monitor_errors;
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED: %0d checks", checks);
    $finish;
  end

endmodule
