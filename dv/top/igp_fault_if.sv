// Fault injection requests and design peeks

interface igp_fault_if (
    input logic clk
);
  // Requests from the test, served by the testbench at the next falling edge
  int unsigned action;
  int unsigned requests;
  int unsigned served;
  int unsigned fault_cycle;

  // Peeks into the design
  logic        wipe_busy;
  int unsigned rows_set;
  int unsigned wipes;
  int unsigned wipe_end_cycle;
  int unsigned rows_after_wipe;

  // Response wipe peeks, refreshed at every falling edge: the secret register groups
  // that are not all zero, the Keccak unit taking the last response lane of a KDF in
  // this cycle, and, while secret_watch is set, the work RAM rows from SECRET_ROW0 up
  // that are not all zero
  logic [7:0]  secret_set;
  logic        kdf_last_lane;
  logic        secret_watch;
  int unsigned secret_rows_set;

  // Keccak unit mode, and a lane taken at the next edge, to time the status forces
  logic [1:0]  keccak_mode;
  logic        keccak_lane;

  // Masked Keccak path, refreshed at every falling edge: the share groups that are not
  // all zero, the Keccak done and keystream seed done pulses, and the vault's lane
  // register ports
  logic [7:0]  mask_set;
  logic        keccak_done;
  logic        seed_done;
  logic [63:0] vault_lane_a;
  logic [63:0] vault_lane_b;

  // Keystream state not zero, changed from one live value to another, and the busy
  // flags of the generator and the Keccak unit
  logic        stream_live;
  logic        stream_moved;
  logic        stream_busy;
  logic        keccak_busy;

  // Keystream state in the cycle of the last seed done, and the seed dones seen
  logic [8*288-1:0] seed_state;
  int unsigned seed_dones;

  // Keystream deposit: the Keccak mode whose busy cycles an armed deposit counts
  // (any mode while stream_any is set), the generator state live, the seeded flag set,
  // the Keccak unit busy and its mode in the deposit cycle, and the first busy cycle
  // from it on
  bit          stream_any;
  logic [1:0]  stream_mode;
  logic        deposit_live;
  logic        deposit_seeded;
  logic        deposit_busy;
  logic [1:0]  deposit_mode;
  int unsigned first_busy;

  // PUF raw capture register, which holds each readout word for one cycle
  logic [31:0] raw_word;

  // Set while the fatal alert is expected
  logic        fatal_allowed;

  // Decoder pair, done pulse, decision code and unit status faults. A request arms
  // one of them, and the testbench fires it when its trigger comes. For a unit
  // status force, status_code holds the forced code.
  int unsigned target;
  int unsigned trigger;
  int unsigned trigger_at;
  logic [31:0] mask;
  int unsigned status_unit;
  logic [3:0]  status_code;
  bit          armed;
  bit          fired;
  int unsigned symbol;
  int unsigned seen;

  // Done pulses, feed transfers, candidate reads and the clear as the design sees
  // them in this cycle, forces included, and the lockstep flag
  logic        enc_done;
  logic        gmd_done;
  logic        hlp_done;
  logic        kc_done;
  logic        pass_done;
  logic        window_level_done;
  logic        feed_transfer;
  logic        gmd_start;
  logic        cand_read;
  logic        datapath_clear;
  logic [1:0]  flag_state;
  // Pair outputs of the last decode: the trial pass flags of both levels at the
  // level-1 done and at the GMD done, the failure flag, and the dones counted.
  // level_done follows the pair's level-1 done in every cycle, feed_index holds the
  // index of the last feed transfer.
  logic        level_done;
  logic [31:0] level1_pass;
  logic [31:0] trial_pass;
  logic        gmd_fail;
  int unsigned level_dones;
  int unsigned gmd_dones;
  logic [31:0] feed_index;

  // Work RAM rows in the cycle of the last GMD start, and the starts counted
  logic [63:0] rows_at_start[256];
  int unsigned gmd_starts;

  // Cleared by the netlist hooks, whose design keeps none of the decode peeks above
  bit          decode_peeks;

  // Idle watch of the decoder clocks, on while clock_watch is set: the decodes seen,
  // the idle stretches closed after their results and the cycles checked in them
  logic        clock_watch;
  int unsigned clock_decodes;
  int unsigned clock_stretches;
  int unsigned clock_checked;

  // Public-key engine, refreshed at every falling edge: the run step going, the
  // ladder steps it has ended, its busy flag and clock enable, the register groups
  // that are not all zero and the check codes at the run's done. The attest tests arm
  // one deposit plan through their own requests, served at the next falling edge like
  // the fault requests above, and pka_rows_set counts the engine's work RAM rows that
  // are not all zero when attest_action asks for it.
  logic        pka_run;
  logic        pka_busy;
  logic        pka_clock;
  logic [3:0]  pka_set;
  logic [17:0] pka_codes;
  int unsigned pka_runs;
  int unsigned ladder_steps;
  int unsigned pka_rows_set;
  int unsigned attest_action;
  int unsigned attest_requests;
  int unsigned attest_served;
  int unsigned attest_target;
  int unsigned attest_step;
  bit          attest_fired;
  int unsigned attest_deposits;
  int unsigned attest_fired_cycle;
  int unsigned attest_fired_step;

  initial begin
    pka_run = 1'b0;
    pka_busy = 1'b0;
    pka_clock = 1'b0;
    pka_set = '0;
    pka_codes = '0;
    pka_runs = 0;
    ladder_steps = 0;
    pka_rows_set = 0;
    attest_action = 0;
    attest_requests = 0;
    attest_served = 0;
    attest_target = 0;
    attest_step = 0;
    attest_fired = 1'b0;
    attest_deposits = 0;
    attest_fired_cycle = 0;
    attest_fired_step = 0;
    action = 0;
    requests = 0;
    served = 0;
    fault_cycle = 0;
    rows_set = 0;
    wipes = 0;
    wipe_end_cycle = 0;
    rows_after_wipe = 0;
    secret_set = '0;
    kdf_last_lane = 1'b0;
    secret_watch = 1'b0;
    secret_rows_set = 0;
    keccak_mode = '0;
    keccak_lane = 1'b0;
    mask_set = '0;
    keccak_done = 1'b0;
    seed_done = 1'b0;
    vault_lane_a = '0;
    vault_lane_b = '0;
    stream_live = 1'b0;
    stream_moved = 1'b0;
    stream_busy = 1'b0;
    keccak_busy = 1'b0;
    seed_state = '0;
    seed_dones = 0;
    stream_any = 1'b1;
    stream_mode = '0;
    deposit_live = 1'b0;
    deposit_seeded = 1'b0;
    deposit_busy = 1'b0;
    deposit_mode = '0;
    first_busy = 0;
    raw_word = '0;
    fatal_allowed = 1'b0;
    target = 0;
    trigger = 0;
    trigger_at = 0;
    mask = '0;
    status_unit = 0;
    status_code = '0;
    armed = 1'b0;
    fired = 1'b0;
    symbol = 0;
    seen = 0;
    enc_done = 1'b0;
    gmd_done = 1'b0;
    hlp_done = 1'b0;
    kc_done = 1'b0;
    pass_done = 1'b0;
    window_level_done = 1'b0;
    feed_transfer = 1'b0;
    gmd_start = 1'b0;
    cand_read = 1'b0;
    datapath_clear = 1'b0;
    flag_state = '0;
    level_done = 1'b0;
    level1_pass = '0;
    trial_pass = '0;
    gmd_fail = 1'b0;
    level_dones = 0;
    gmd_dones = 0;
    feed_index = '0;
    gmd_starts = 0;
    foreach (rows_at_start[row]) rows_at_start[row] = '0;
    decode_peeks = 1'b1;
    clock_watch = 1'b0;
    clock_decodes = 0;
    clock_stretches = 0;
    clock_checked = 0;
  end
endinterface
