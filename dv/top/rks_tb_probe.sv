// Admission probe of rks_disp

`include "rks_defines.svh"

// The probe reads rks_disp by hierarchical reference, so a netlist build has none
`ifndef RKS_GATE
module rks_tb_probe
  import rks_pkg::*;
  import rks_disp_pkg::*;
  import rks_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  localparam int Depth = 4;
  localparam int NoQueue = -1;

  typedef logic [IQ_CNT_W-1:0] held_t;

  // Admission of one RN0 cycle, and the queue state that forms the next
  // cycle's rooms
  typedef struct packed {
    tmask_t                                  active;
    logic                                    drain;
    tmask_t                                  walk;
    tmask_t                                  serial;
    tmask_t                                  squash;
    tmask_t                                  susp;
    tmask_t                                  elig;
    tmask_t                                  pick_hot;
    tmask_t                                  restore_wait;
    tmask_t                                  resolving;
    tid_t [NUM_THREADS-1:0]                  prio;
    logic                                    rn1_return;
    rb_need_t [NUM_THREADS-1:0]              need;
    port_e [NUM_THREADS-1:0]                 port;
    count_t [NUM_THREADS-1:0]                count;
    tmask_t                                  fit;
    tmask_t                                  rob_room;
    tmask_t                                  lq_room;
    tmask_t                                  sq_room;
    count_t [NUM_THREADS-1:0]                int_limit;
    count_t [NUM_THREADS-1:0]                fp_limit;
    logic [PREG_CNT_W-1:0]                   int_free;
    logic [NUM_THREADS-1:0][PREG_CNT_W-1:0]  int_occ;
    logic [NUM_THREADS-1:0][NUM_IQ-1:0]      iq_room;
    held_t [NUM_IQ-1:0][NUM_THREADS-1:0]     held;
    held_t [NUM_IQ-1:0]                      total;
    held_t [NUM_IQ-1:0][NUM_THREADS-1:0]     base;
    left_t [NUM_IQ-1:0]                      spare;
    held_t [NUM_THREADS-1:0][NUM_IQ-1:0]     deficit;
    held_t [NUM_THREADS-1:0][NUM_IQ-1:0]     raise;
    logic [NUM_THREADS-1:0][NUM_IQ-1:0]      cut;
    logic [NUM_THREADS-1:0][NUM_IQ-1:0][7:0] hold;
    left_t [NUM_IQ-1:0]                      raise_cost;
    tmask_t [NUM_IQ-1:0]                     raise_cand;
    count_t [NUM_IQ-1:0]                     pick_beyond;
    count_t [NUM_THREADS-1:0][NUM_IQ-1:0]    grp_iq;
    logic                                    capped;
    held_t [NUM_IQ-1:0]                      cap;
  } sample_t;

  sample_t ring      [Depth];
  sample_t now;
  longint  cycle;
  bit      enabled;
  longint  show_from;
  longint  show_to;

  initial begin
    int on;
    on = 1;
    show_from = -1;
    show_to = -1;
    void'($value$plusargs("admit_probe=%d", on));
    void'($value$plusargs("admit_probe_from=%d", show_from));
    void'($value$plusargs("admit_probe_to=%d", show_to));
    enabled = on != 0;
    cycle   = 0;
  end

  // Copy the admission state of the cycle that ends at this edge
  always_comb begin
    now.active       = tb_top.u_dut.u_disp.active_i;
    now.drain        = tb_top.u_dut.u_disp.drain_i;
    now.walk         = tb_top.u_dut.u_disp.walk_busy_i;
    now.serial       = tb_top.u_dut.u_disp.ser_block_q;
    now.squash       = tb_top.u_dut.u_disp.squash_thread;
    now.susp         = tb_top.u_dut.u_disp.susp_i;
    now.elig         = tb_top.u_dut.u_disp.elig;
    now.pick_hot     = tb_top.u_dut.u_disp.pick_hot;
    now.restore_wait = tb_top.u_dut.u_disp.restore_wait_q;
    now.resolving    = tb_top.u_dut.u_disp.resolving_i;
    now.prio         = tb_top.u_dut.u_disp.prio_i;
    now.rn1_return   = tb_top.u_dut.u_disp.rn1_return;
    now.capped       = tb_top.u_dut.u_disp.u_queue.capped;
    now.int_free     = tb_top.u_dut.u_disp.int_free_i;
    now.int_occ      = tb_top.u_dut.u_disp.int_occ_i;
    for (int t = 0; t < NUM_THREADS; t++) begin
      now.need[t]      = tb_top.u_dut.u_disp.rb_need_i[t][0];
      now.port[t]      = tb_top.u_dut.u_disp.grp_port[t][0];
      now.count[t]     = tb_top.u_dut.u_disp.grp_count[t];
      now.fit[t]       = tb_top.u_dut.u_disp.grp_fit[t][0];
      now.rob_room[t]  = tb_top.u_dut.u_disp.rob_room_q[t][0];
      now.lq_room[t]   = tb_top.u_dut.u_disp.lq_room_q[t][0];
      now.sq_room[t]   = tb_top.u_dut.u_disp.sq_room_q[t][0];
      now.int_limit[t] = tb_top.u_dut.u_disp.int_limit[t];
      now.fp_limit[t]  = tb_top.u_dut.u_disp.fp_limit[t];
      for (int q = 0; q < NUM_IQ; q++) begin
        now.iq_room[t][q] = tb_top.u_dut.u_disp.iq_room[t][q][0];
        now.held[q][t]    = tb_top.u_dut.u_disp.u_queue.iq_thread_q[q][t];
        now.base[q][t]    = tb_top.u_dut.u_disp.u_queue.iq_base[q][t];
        now.deficit[t][q] = held_t'(tb_top.u_dut.u_disp.u_queue.deficit[t][q]);
        now.raise[t][q]   = held_t'(tb_top.u_dut.u_disp.u_queue.raise_q[t][q]);
        now.hold[t][q]    = 8'(tb_top.u_dut.u_disp.u_queue.short_q[t][q]);
        now.grp_iq[t][q]  = tb_top.u_dut.u_disp.u_queue.grp_iq_i[t][q];
        now.cut[t][q]     = tb_top.u_dut.u_disp.grp_short[t][q];
      end
    end
    for (int q = 0; q < NUM_IQ; q++) begin
      now.total[q]       = tb_top.u_dut.u_disp.u_queue.iq_total_q[q];
      now.spare[q]       = tb_top.u_dut.u_disp.u_queue.spare[q];
      now.raise_cost[q]  = tb_top.u_dut.u_disp.u_queue.raise_cost[q];
      now.raise_cand[q]  = tb_top.u_dut.u_disp.u_queue.raise_cand[q];
      now.pick_beyond[q] = tb_top.u_dut.u_disp.u_queue.pick_beyond[q];
      now.cap[q]         = tb_top.u_dut.u_disp.u_queue.cfg_i.queue_cap[q];
    end
  end

  function automatic string queue_name(int q);
    if (q == int'(IQ_INT0)) return "INT0";
    if (q == int'(IQ_INT1)) return "INT1";
    if (q == int'(IQ_MEM)) return "MEM";
    return "FP";
  endfunction

  // Queue of the head uop, as rks_disp_admit binds it
  function automatic int head_queue(sample_t s, int t);
    unique case (s.need[t].steer)
      STEER_ALU0: return int'(IQ_INT0);
      STEER_ALU2: return int'(IQ_INT1);
      STEER_ANY: return s.port[t] == PORT_ALU2 ? int'(IQ_INT1) : int'(IQ_INT0);
      STEER_MEM: return int'(IQ_MEM);
      STEER_FP0, STEER_FP1: return HAS_FP ? NUM_IQ - 1 : NoQueue;
      default: return NoQueue;
    endcase
  endfunction

  // Print one count per thread: 0 held, 1 raise, 2 hold cycles left
  function automatic string per_thread(sample_t s, int q, int what);
    string text;
    int    value;
    text = "";
    for (int u = 0; u < NUM_THREADS; u++) begin
      value = what == 0 ? int'(s.held[q][u]) : what == 1 ? int'(s.raise[u][q]) : int'(s.hold[u][q]);
      if (u != 0) text = {text, "/"};
      text = {text, $sformatf("%0d", value)};
    end
    return text;
  endfunction

  // Name the thread granted raise steps at a cost in queue q
  function automatic string grant(sample_t s, int q);
    string text;
    text = $sformatf("%0d", int'(s.raise_cost[q]));
    for (int u = 0; u < NUM_THREADS; u++) begin
      if (s.raise_cand[q][u] && s.raise_cost[q] != 0) text = {text, $sformatf(" to thread %0d", u)};
    end
    return text;
  endfunction

  // Queue state of a cycle, for the cycles printed by range
  function automatic string queues(sample_t s);
    string text;
    text = "";
    for (int q = 0; q < NUM_IQ; q++) begin
      text = {
        text,
        $sformatf(
            "; %s held %s free %0d raises %s holds %s cut %b granted %s",
            queue_name(
                q
            ),
            per_thread(
                s, q, 0
            ),
            int'(IQ_SIZE) - int'(s.total[q]),
            per_thread(
                s, q, 1
            ),
            per_thread(
                s, q, 2
            ),
            cut_mask(
                s, q
            ),
            grant(
                s, q
            )
        )
      };
    end
    return text;
  endfunction

  function automatic tmask_t cut_mask(sample_t s, int q);
    tmask_t mask;
    for (int u = 0; u < NUM_THREADS; u++) mask[u] = s.cut[u][q];
    return mask;
  endfunction

  // Find why thread t had no room in queue q. The room was formed in the cycle
  // before (b) from its count less the pick, or without the pick when the
  // picked group is discarded at RN1 now. It is recomputed without the other
  // threads' reserve raises to tell a raise from a full queue.
  function automatic string queue_refusal(sample_t s, sample_t b, int t, int q);
    int    unpicked;
    int    own;
    int    cap_left;
    int    sub;
    int    cost;
    int    shared;
    int    plain[NUM_THREADS];
    int    extra;
    int    sub_plain;
    int    shared_plain;
    string raised;
    string cause;
    string note;
    unpicked = int'(s.rn1_return);
    own = b.pick_hot[t] && unpicked == 0 ? int'(b.grp_iq[t][q]) : 0;
    cap_left = b.capped ? int'(b.cap[q]) - int'(b.base[q][t]) - own : IQ_SIZE;
    cost = b.raise_cand[q][t] ? 0 : int'(b.raise_cost[q]);
    sub = unpicked != 0 ? 0 : b.pick_hot[t] ? int'(b.grp_iq[t][q]) : int'(b.pick_beyond[q]);
    shared = int'(b.spare[q]) + int'(b.deficit[t][q]) - cost - sub;

    // Deficits without raises, and the pick's entries beyond them
    extra = 0;
    sub_plain = 0;
    raised = "";
    for (int u = 0; u < NUM_THREADS; u++) begin
      plain[u] = b.active[u] && int'(b.base[q][u]) < int'(QUEUE_RESERVE) ?
                 int'(QUEUE_RESERVE) - int'(b.base[q][u]) : 0;
      if (b.pick_hot[u] && int'(b.grp_iq[u][q]) > plain[u]) begin
        sub_plain = int'(b.grp_iq[u][q]) - plain[u];
      end
      if (u == t) continue;
      extra += int'(b.deficit[u][q]) - plain[u];
      if (int'(b.deficit[u][q]) > plain[u] || (b.raise_cand[q][u] && b.raise_cost[q] != 0)) begin
        raised = {raised, $sformatf(" %0d", u)};
      end
    end
    if (unpicked != 0) sub_plain = 0;
    if (b.pick_hot[t] && unpicked == 0) sub_plain = int'(b.grp_iq[t][q]);
    shared_plain = int'(b.spare[q]) + int'(b.deficit[t][q]) + extra - sub_plain;

    if (cap_left < 1) begin
      cause = $sformatf("at its cap of %0d", int'(b.cap[q]));
    end else if (shared >= 1) begin
      cause = $sformatf("room recomputed as %0d, which disagrees", shared);
    end else if (shared_plain >= 1) begin
      cause = {"by the raised reserve of thread", raised};
    end else begin
      cause = "with no shared entry left beyond the reserves";
    end
    note = "";
    if (unpicked != 0) note = ", room formed without the discarded pick";
    return $sformatf(
        "%s room, %s (held %s, free %0d; in the cycle before raises %s, holds %s, granted %s%s; room %0d, %0d without the raises of others)",
        queue_name(
            q
        ),
        cause,
        per_thread(
            s, q, 0
        ),
        int'(IQ_SIZE) - int'(s.total[q]),
        per_thread(
            b, q, 1
        ),
        per_thread(
            b, q, 2
        ),
        grant(
            b, q
        ),
        note,
        shared,
        shared_plain
    );
  endfunction

  function automatic string registers(sample_t s);
    string text;
    text = $sformatf("integer register limit 0 (free %0d, in flight", int'(s.int_free));
    for (int u = 0; u < NUM_THREADS; u++) begin
      text = {text, u == 0 ? string'(" ") : string'("/"), $sformatf("%0d", int'(s.int_occ[u]))};
    end
    return {text, ")"};
  endfunction

  // Resources that refused the head uop of thread t
  function automatic string refusal(sample_t s, sample_t b, int t);
    string text;
    int    q;
    bit    branch;
    text = "";
    q = head_queue(s, t);
    branch = s.need[t].steer == STEER_ALU0;
    if (!s.rob_room[t]) text = {text, ", ROB partition full"};
    if (s.need[t].int_dst && s.int_limit[t] == '0) text = {text, ", ", registers(s)};
    if (HAS_FP && s.need[t].fp_dst && s.fp_limit[t] == '0) text = {text, ", FP register limit 0"};
    if ((s.need[t].load || branch) && !s.lq_room[t]) text = {text, ", LQ full"};
    if ((s.need[t].store || branch) && !s.sq_room[t]) text = {text, ", SQ full"};
    if (q != NoQueue && !s.iq_room[t][q]) text = {text, ", ", queue_refusal(s, b, t, q)};
    if (text == "") return " no resource that refused it";
    return {" ", text.substr(2, text.len() - 1)};
  endfunction

  function automatic string thread_state(sample_t s, sample_t b, int t, int picked);
    if (!s.active[t]) return "inactive";
    if (s.drain) return "not admissible, drain";
    if (s.squash[t]) return "not admissible, its squash cycle";
    if (s.walk[t]) return "not admissible, ROB walk";
    if (s.serial[t]) return "not admissible, behind a serializing uop";
    if (!s.need[t].valid) return "not admissible, rename buffer empty";
    if (!s.fit[t]) return {"not admissible, head uop refused by", refusal(s, b, t)};
    if (s.susp[t]) return "admissible but suspended";
    if (s.pick_hot[t]) return "admissible, picked";
    return $sformatf("admissible, behind thread %0d", picked);
  endfunction

  function automatic string describe(sample_t s, sample_t b, bit detail);
    string text;
    string target;
    int    picked;
    int    q;
    picked = -1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (s.pick_hot[t]) picked = t;
    end
    text = "no pick";
    if (picked >= 0) text = $sformatf("pick thread %0d x%0d", picked, int'(s.count[picked]));
    text = {
      text, $sformatf(", restore marks %b, resolving %b, order", s.restore_wait, s.resolving)
    };
    for (int i = 0; i < NUM_THREADS; i++) text = {text, $sformatf(" %0d", s.prio[i])};
    if (s.drain) text = {text, ", drain"};
    if (s.rn1_return) text = {text, ", RN1 group discarded"};
    for (int t = 0; t < NUM_THREADS; t++) begin
      q = head_queue(s, t);
      target = "";
      if (s.need[t].int_dst) target = " with an integer destination";
      if (q != NoQueue) target = {target, " for ", queue_name(q)};
      text = {
        text,
        $sformatf(
            "; thread %0d (head %s%s): %s",
            t,
            s.need[t].steer.name(),
            target,
            thread_state(
                s, b, t, picked
            )
        )
      };
    end
    if (detail) text = {text, queues(s)};
    return text;
  endfunction

  // Keep the text of every RN0 cycle whose group the trace does not show, and
  // print the cycles asked for
  always @(posedge clk_i) begin
    rn1_sum_t trace;
    longint   p;
    string    text;
    bit       shown;
    if (!rst_ni) begin
      cycle = 0;
    end else if (enabled) begin
      ring[int'(cycle%Depth)] = now;
      trace = tb_top.u_dut.rename_trace_o;
      p = cycle - 2;
      shown = p >= show_from && p <= show_to;
      if (p >= 1 && (!(trace.valid && trace.count != '0) || shown)) begin
        text = describe(ring[int'(p%Depth)], ring[int'((p-1)%Depth)], shown);
        admit_probe_text[int'(p%ADMIT_PROBE_RING)] = text;
        admit_probe_cycle[int'(p%ADMIT_PROBE_RING)] = p;
        if (shown) begin
          $display("INFO: admission probe: RN0 cycle %0d: %s", p, text);
        end
      end
      cycle++;
    end
  end

endmodule
`endif
