// Rakvere-SMT testbench configuration, random numbers and errors

// Stimulus knobs of the neighbor models
class rks_tb_cfg;
  int     threads                          = NUM_THREADS;
  int     rb_depth                         = RB_DEPTH;
  longint seed                             = 1;
  int     mispredict                       = 20;
  int     jal_mispredict                   = 0;
  int     turnaround                       = 0;
  int     slot_empty                       = 10;
  int     starve                           = 0;
  int     starve_length                    = 40;
  int     miss                             = 2;
  int     miss_latency                     = 300;
  int     release_block                    = 10;
  int     drain_delay                      = 8;
  int     mtime_divider                    = 16;
  int     ext_irq                          = 0;
  int     x0_valid                         = 0;
  int     viol                             = 0;
  int     fill_gap                         = 3;
  int     min_fill_pending                 = 0;
  int     fill_hold_period                 = 0;
  int     fill_hold_phase                  = 0;
  int     min_older_jumps                  = -1;
  int     fe_start                         = 0;
  int     measure_from                     = 0;
  int     measure_cycles                   = 0;
  int     progress_bound                   = 0;
  int     susp_watch                       = 0;
  int     window                           = WINDOW_RESET;
  int     window_reset                     = WINDOW_RESET;
  int     mispredict_threads               = 'hf;
  int     hold_wrong_path                  = 0;
  int     loss_check                       = 0;
  int     min_recoveries                   = 0;
  int     two_pending                      = 0;
  int     min_pending                      = 0;
  int     min_late_older                   = 0;
  int     aside_no_register                = 0;
  int     free_sample                      = 0;
  string  programs          [NUM_THREADS];

  // Sizes the rename-loss check needs, with every thread active
  int     rob_part                         = ROB_SIZE / NUM_THREADS;
  int     shared_regs                      = NUM_PREG_INT - NUM_THREADS * NUM_AREG_INT;
  int     queue_cap                        = QUEUE_CAP_RESET;
  int     iq_size                          = IQ_SIZE;
  int     lq_size                          = LQ_PER_THREAD;
  int     sq_size                          = SQ_PER_THREAD;
  int     ckpt_per_thread                  = CKPT_PER_THREAD;
  int     num_ckpt                         = NUM_CKPT;

  // Read an integer plusarg, leaving the default when it is absent
  function int knob(string name, int value);
    int read;
    if ($value$plusargs({name, "=%d"}, read)) return read;
    return value;
  endfunction

  function void read_plusargs();
    longint read;
    if ($value$plusargs("seed=%d", read)) seed = read;
    mispredict = knob("mispredict", mispredict);
    jal_mispredict = knob("jal_mispredict", jal_mispredict);
    turnaround = knob("turnaround", turnaround);
    slot_empty = knob("slot_empty", slot_empty);
    starve = knob("starve", starve);
    starve_length = knob("starve_length", starve_length);
    miss = knob("miss", miss);
    miss_latency = knob("miss_latency", miss_latency);
    release_block = knob("release_block", release_block);
    drain_delay = knob("drain_delay", drain_delay);
    mtime_divider = knob("mtime_divider", mtime_divider);
    ext_irq = knob("ext_irq", ext_irq);
    x0_valid = knob("x0_valid", x0_valid);
    viol = knob("viol", viol);
    fill_gap = knob("fill_gap", fill_gap);
    min_fill_pending = knob("min_fill_pending", min_fill_pending);
    fill_hold_period = knob("fill_hold_period", fill_hold_period);
    fill_hold_phase = knob("fill_hold_phase", fill_hold_phase);
    min_older_jumps = knob("min_older_jumps", min_older_jumps);
    measure_from = knob("measure_from", measure_from);
    measure_cycles = knob("measure_cycles", measure_cycles);
    mispredict_threads = knob("mispredict_threads", mispredict_threads);
    hold_wrong_path = knob("hold_wrong_path", hold_wrong_path);
    loss_check = knob("loss_check", loss_check);
    min_recoveries = knob("min_recoveries", min_recoveries);
    two_pending = knob("two_pending", two_pending);
    min_pending = knob("min_pending", min_pending);
    min_late_older = knob("min_late_older", min_late_older);
    aside_no_register = knob("aside_no_register", aside_no_register);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!$value$plusargs($sformatf("prog%0d=%%s", t), programs[t])) programs[t] = "";
    end
  endfunction
endclass

// Xorshift stream from the seed. The draws are made in a fixed order every
// cycle, so a seed replays a run exactly and $urandom's stream stays untouched.
class rks_tb_rng;
  bit [63:0] state;

  function void start(longint seed);
    state = 64'(seed) * 64'h9e37_79b9_7f4a_7c15 + 64'd1;
  endfunction

  function bit [63:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function bit chance(int percent);
    return int'(next() % 64'd100) < percent;
  endfunction

  function bit chance_permille(int permille);
    return int'(next() % 64'd1000) < permille;
  endfunction

  // Draw in [0, n)
  function longint below(longint n);
    return longint'(next() % 64'(n));
  endfunction
endclass

// Error count and the model cycle that messages name
class rks_tb_log;
  longint cycle;
  int     errors;

  function void error(string text);
    errors++;
    if (errors > MAX_ERRORS) return;
    $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction
endclass

// Sign-extend the low bits of a value
function automatic bit [63:0] sext(bit [63:0] value, int bits);
  bit [63:0] mask;
  if (bits >= 64) return value;
  mask = 64'd1 << (bits - 1);
  value &= (64'd1 << bits) - 64'd1;
  return (value ^ mask) - mask;
endfunction

// Text by condition; a conditional operator on literals would pad them to one width
function automatic string either(bit condition, string when_true, string when_false);
  return condition ? when_true : when_false;
endfunction
