// ROB walk engine, shared by every thread

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_rob_walk
  import rks_pkg::*;
  import rks_rob_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  part_t      [NUM_THREADS-1:0] part_i,
    input  robid_t     [NUM_THREADS-1:0] tail_i,
    input  walk_req_t                    walk_req_i,
    input  logic                         cancel_i,
    input  tid_t                         cancel_tid_i,
    input  walk_req_t                    trap_req_i,
    output robid_t                       read_pos_o,
    output tid_t                         read_tid_o,
    input  rob_info_t  [ WALK_WIDTH-1:0] read_info_i,
    output walk_t      [ WALK_WIDTH-1:0] walk_o,
    output tmask_t                       busy_o,
    output walk_done_t                   done_o
);

  localparam int unsigned WALK_CNT_W = $clog2(WALK_WIDTH + 1);

  logic                     run_q;
  tid_t                     run_tid_q;
  robid_t                   run_cur_q;
  robid_t                   run_stop_q;
  logic                     run_trap_q;

  logic                     run_d;
  tid_t                     run_tid_d;
  robid_t                   run_cur_d;
  robid_t                   run_stop_d;
  logic                     run_trap_d;

  tmask_t                   pend_q;
  tmask_t                   pend_trap_q;
  robid_t [NUM_THREADS-1:0] pend_stop_q;
  tmask_t                   queue;
  tmask_t                   queue_trap;
  tmask_t                   pend_d;
  tmask_t                   pend_trap_d;
  robid_t [NUM_THREADS-1:0] pend_stop_d;

  robid_t                   mask;
  logic   [  ROB_CNT_W-1:0] remain;
  logic   [ WALK_CNT_W-1:0] step;
  logic                     last;
  robid_t                   cur_next;
  logic                     hit_cancel;
  logic                     hit_trap;
  logic                     hit_extend;
  logic                     free_engine;

  // Measure the rest of the running walk
  always_comb begin
    mask       = part_i[run_tid_q].mask;
    remain     = ROB_CNT_W'((run_cur_q - run_stop_q) & mask) + 1'b1;
    last       = remain <= ROB_CNT_W'(WALK_WIDTH);
    step       = last ? WALK_CNT_W'(remain) : WALK_CNT_W'(WALK_WIDTH);
    cur_next   = (run_cur_q & ~mask) | ((run_cur_q - robid_t'(step)) & mask);
    hit_cancel = run_q && cancel_i && (cancel_tid_i == run_tid_q);
    hit_trap   = run_q && trap_req_i.valid && (trap_req_i.tid == run_tid_q);
    hit_extend = run_q && walk_req_i.valid && (walk_req_i.tid == run_tid_q);
  end

  // Read the entries at and below the current position, youngest in slot 0
  assign read_pos_o = (run_cur_q & ~mask) | ((run_cur_q - robid_t'(WALK_WIDTH - 1)) & mask);
  assign read_tid_o = run_tid_q;

  always_comb begin
    for (int k = 0; k < WALK_WIDTH; k++) begin
      walk_o[k] = '0;
      walk_o[k].valid = run_q && !hit_cancel && (WALK_CNT_W'(k) < step) && read_info_i[k].dst_valid;
      walk_o[k].tid = run_tid_q;
      walk_o[k].map_write = !run_trap_q && !hit_trap;
      walk_o[k].rclass = read_info_i[k].rclass;
      walk_o[k].areg = read_info_i[k].areg;
      walk_o[k].preg = read_info_i[k].preg;
      walk_o[k].preg_old = read_info_i[k].preg_old;
    end
  end

  // Queue, convert and cancel requests per thread
  always_comb begin
    queue       = pend_q;
    queue_trap  = pend_trap_q;
    pend_stop_d = pend_stop_q;

    if (walk_req_i.valid && !hit_extend) begin
      if (pend_q[walk_req_i.tid] || !walk_req_i.empty) begin
        queue[walk_req_i.tid]       = 1'b1;
        pend_stop_d[walk_req_i.tid] = walk_req_i.stop;
      end
    end
    if (cancel_i) begin
      queue[cancel_tid_i] = 1'b0;
    end
    if (trap_req_i.valid && !hit_trap) begin
      if (pend_q[trap_req_i.tid] || !trap_req_i.empty) begin
        queue[trap_req_i.tid]       = 1'b1;
        queue_trap[trap_req_i.tid]  = 1'b1;
        pend_stop_d[trap_req_i.tid] = trap_req_i.stop;
      end
    end
  end

  // Advance, redirect or finish the running walk, then start the next one
  always_comb begin
    run_d      = run_q;
    run_tid_d  = run_tid_q;
    run_cur_d  = run_cur_q;
    run_stop_d = run_stop_q;
    run_trap_d = run_trap_q;
    done_o     = '0;

    if (run_q) begin
      run_cur_d = cur_next;
      if (hit_cancel) begin
        run_d = 1'b0;
      end else if (hit_trap) begin
        run_stop_d = trap_req_i.stop;
        run_trap_d = 1'b1;
      end else if (hit_extend) begin
        run_stop_d = walk_req_i.stop;
      end else if (last) begin
        run_d        = 1'b0;
        done_o.valid = 1'b1;
        done_o.tid   = run_tid_q;
        done_o.trap  = run_trap_q;
        done_o.stop  = run_stop_q;
      end
    end

    pend_d      = queue;
    pend_trap_d = queue_trap;
    free_engine = !run_d;
    if (free_engine) begin
      for (int t = NUM_THREADS - 1; t >= 0; t--) begin
        if (queue[t]) begin
          run_d      = 1'b1;
          run_tid_d  = tid_t'(t);
          run_cur_d  = (tail_i[t] & ~part_i[t].mask) | ((tail_i[t] - 1'b1) & part_i[t].mask);
          run_stop_d = pend_stop_d[t];
          run_trap_d = queue_trap[t];
        end
      end
      if (run_d) begin
        pend_d[run_tid_d]      = 1'b0;
        pend_trap_d[run_tid_d] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= 1'b0;
      run_tid_q   <= '0;
      run_cur_q   <= '0;
      run_stop_q  <= '0;
      run_trap_q  <= 1'b0;
      pend_q      <= '0;
      pend_trap_q <= '0;
      pend_stop_q <= '0;
    end else begin
      run_q       <= run_d;
      run_tid_q   <= run_tid_d;
      run_cur_q   <= run_cur_d;
      run_stop_q  <= run_stop_d;
      run_trap_q  <= run_trap_d;
      pend_q      <= pend_d;
      pend_trap_q <= pend_trap_d;
      pend_stop_q <= pend_stop_d;
    end
  end

  always_comb begin
    busy_o = pend_q;
    if (run_q) begin
      busy_o[run_tid_q] = 1'b1;
    end
  end

  // Count the cycles of the running walk, saturating
  localparam int unsigned WALK_CYCLES_W = 4;
  localparam int unsigned WALK_MEDIUM_MAX = 8;

  logic [WALK_CYCLES_W-1:0] walk_cycles_q;
  logic [WALK_CYCLES_W-1:0] walk_cycles_d;

  always_comb begin
    walk_cycles_d = walk_cycles_q;
    if (!run_q || hit_cancel || done_o.valid) begin
      walk_cycles_d = '0;
    end else if (walk_cycles_q != '1) begin
      walk_cycles_d = walk_cycles_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_cycles_q <= '0;
    end else begin
      walk_cycles_q <= walk_cycles_d;
    end
  end

  // Cover walks that end after one, two to eight, or nine or more cycles
  `RKS_COVER(c_walk_short, done_o.valid && (walk_cycles_q == '0))
  `RKS_COVER(
      c_walk_medium,
      done_o.valid && (walk_cycles_q != '0) && (walk_cycles_q < WALK_CYCLES_W'(WALK_MEDIUM_MAX)))
  `RKS_COVER(c_walk_long, done_o.valid && (walk_cycles_q >= WALK_CYCLES_W'(WALK_MEDIUM_MAX)))

  // Check the walk stays inside its range and one request is handled a cycle
  `RKS_ASSERT_INV(a_walk_step_in_range, !run_q || (step != '0))
  `RKS_ASSERT_INV(a_walk_pending_not_running, !run_q || !pend_q[run_tid_q])
  `RKS_ASSERT_INV(a_walk_one_request, !(walk_req_i.valid && trap_req_i.valid))
  `RKS_ASSERT_INV(a_walk_trap_not_empty,
                  !hit_trap || (((cur_next - trap_req_i.stop) & mask) != mask))
  `RKS_ASSERT_INV(a_walk_extend_not_empty,
                  !hit_extend || (((cur_next - walk_req_i.stop) & mask) != mask))

endmodule
