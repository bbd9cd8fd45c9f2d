// Head-group admission of one thread

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_disp_admit
  import rks_pkg::*;
(
    input  logic                                          clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rb_need_t [RENAME_WIDTH-1:0]                   need_i,
    input  logic     [RENAME_WIDTH-1:0]                   rob_room_i,
    input  logic     [   GRP_CNT_W-1:0]                   int_limit_i,
    input  logic     [   GRP_CNT_W-1:0]                   fp_limit_i,
    input  logic     [      NUM_IQ-1:0][RENAME_WIDTH-1:0] iq_room_i,
    input  logic     [RENAME_WIDTH-1:0]                   lq_room_i,
    input  logic     [RENAME_WIDTH-1:0]                   sq_room_i,
    input  logic                                          int1_first_i,
    output logic     [RENAME_WIDTH-1:0]                   fit_o,
    output logic     [   GRP_CNT_W-1:0]                   count_o,
    output logic     [   GRP_CNT_W-1:0]                   int_regs_o,
    output logic     [   GRP_CNT_W-1:0]                   fp_regs_o,
    output logic     [      NUM_IQ-1:0][   GRP_CNT_W-1:0] iq_count_o,
    output logic     [   GRP_CNT_W-1:0]                   queued_o,
    output logic     [   GRP_CNT_W-1:0]                   loads_o,
    output logic     [   GRP_CNT_W-1:0]                   stores_o,
    output logic                                          serialize_o,
    output logic     [      NUM_IQ-1:0]                   short_o,
    output port_e    [RENAME_WIDTH-1:0]                   port_o
);

  localparam int unsigned NumAnyPorts = 3;
  localparam int unsigned RankW = $clog2(RENAME_WIDTH);

  typedef logic [GRP_CNT_W-1:0] count_t;
  typedef logic [RankW-1:0] rank_t;

  // Rooms arrive as thermometer codes: bit j is set when j + 1 entries fit
  function automatic logic [RENAME_WIDTH-1:0] therm_of(count_t limit);
    logic [RENAME_WIDTH-1:0] therm;
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      therm[j] = limit > count_t'(j);
    end
    return therm;
  endfunction

  logic   [RENAME_WIDTH-1:0]             int_room;
  logic   [RENAME_WIDTH-1:0]             fp_room;
  logic   [RENAME_WIDTH-1:0]             branch;
  logic                                  int1_first;
  logic   [RENAME_WIDTH-1:0][NUM_IQ-1:0] uses_queue;
  port_e  [ NumAnyPorts-1:0]             any_order;

  // Rank of each slot among the older slots that take the same resource
  rank_t  [RENAME_WIDTH-1:0]             int_rank;
  rank_t  [RENAME_WIDTH-1:0]             fp_rank;
  rank_t  [RENAME_WIDTH-1:0]             load_rank;
  rank_t  [RENAME_WIDTH-1:0]             store_rank;
  rank_t  [RENAME_WIDTH-1:0][NUM_IQ-1:0] queue_rank;

  // Sums over slots 0 to k
  count_t [RENAME_WIDTH-1:0]             int_upto;
  count_t [RENAME_WIDTH-1:0]             fp_upto;
  count_t [RENAME_WIDTH-1:0]             load_upto;
  count_t [RENAME_WIDTH-1:0]             store_upto;
  count_t [RENAME_WIDTH-1:0][NUM_IQ-1:0] queue_upto;
  count_t [RENAME_WIDTH-1:0]             queued_upto;

  logic   [RENAME_WIDTH-1:0]             slot_ok;
  logic   [RENAME_WIDTH-1:0]             fit;
  logic   [RENAME_WIDTH-1:0]             last;

  assign int_room = therm_of(int_limit_i);
  assign fp_room  = therm_of(fp_limit_i);

  // Order of the three ALU ports for plain ALU uops. While the thread has room
  // for a whole group in both integer queues, the queue occupancy of all
  // threads decides. Otherwise the thread's own rooms decide, so that a
  // thread held to a few entries of a queue is not cut short by its own
  // steering while the other queue has room.
  always_comb begin
    logic int0_none;
    logic int1_none;
    logic int1_more;
    int0_none = !iq_room_i[IQ_INT0][0];
    int1_none = !iq_room_i[IQ_INT1][0];
    int1_more = |(iq_room_i[IQ_INT1] & ~iq_room_i[IQ_INT0]);
    if (iq_room_i[IQ_INT0][RENAME_WIDTH-1] && iq_room_i[IQ_INT1][RENAME_WIDTH-1]) begin
      int1_first = int1_first_i;
    end else begin
      int1_first = int1_more;
    end

    if (int0_none) begin
      any_order[0] = PORT_ALU2;
      any_order[1] = PORT_ALU2;
      any_order[2] = PORT_ALU2;
    end else if (int1_none) begin
      any_order[0] = PORT_ALU1;
      any_order[1] = PORT_ALU0;
      any_order[2] = PORT_ALU1;
    end else if (int1_first) begin
      any_order[0] = PORT_ALU2;
      any_order[1] = PORT_ALU1;
      any_order[2] = PORT_ALU0;
    end else begin
      any_order[0] = PORT_ALU1;
      any_order[1] = PORT_ALU0;
      any_order[2] = PORT_ALU2;
    end
  end

  // Bind each slot to a port and queue
  always_comb begin
    rank_t any_seen;
    any_seen = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      uses_queue[k] = '0;
      port_o[k]     = PORT_ALU0;
      branch[k]     = 1'b0;
      unique case (need_i[k].steer)
        STEER_ALU0: begin
          port_o[k]              = PORT_ALU0;
          uses_queue[k][IQ_INT0] = 1'b1;
          branch[k]              = 1'b1;
        end
        STEER_ALU2: begin
          port_o[k]              = PORT_ALU2;
          uses_queue[k][IQ_INT1] = 1'b1;
        end
        STEER_ANY: begin
          port_o[k] = any_order[(any_seen==rank_t'(NumAnyPorts))?'0 : any_seen];
          if (port_o[k] == PORT_ALU2) begin
            uses_queue[k][IQ_INT1] = 1'b1;
          end else begin
            uses_queue[k][IQ_INT0] = 1'b1;
          end
          any_seen = any_seen + 1'b1;
        end
        STEER_MEM: begin
          port_o[k]             = (need_i[k].store && !need_i[k].load) ? PORT_STORE : PORT_LOAD;
          uses_queue[k][IQ_MEM] = 1'b1;
        end
        STEER_FP0: begin
          port_o[k] = PORT_FP0;
          if (HAS_FP) begin
            uses_queue[k][NUM_IQ-1] = 1'b1;
          end
        end
        STEER_FP1: begin
          port_o[k] = PORT_FP1;
          if (HAS_FP) begin
            uses_queue[k][NUM_IQ-1] = 1'b1;
          end
        end
        default: begin
          port_o[k] = PORT_ALU0;
        end
      endcase
    end
  end

  // Count each resource over the older slots
  always_comb begin
    count_t int_sum;
    count_t fp_sum;
    count_t load_sum;
    count_t store_sum;
    count_t [NUM_IQ-1:0] queue_sum;
    count_t queued_sum;
    queued_sum = '0;
    int_sum   = '0;
    fp_sum    = '0;
    load_sum  = '0;
    store_sum = '0;
    queue_sum = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      int_rank[k]    = rank_t'(int_sum);
      fp_rank[k]     = rank_t'(fp_sum);
      load_rank[k]   = rank_t'(load_sum);
      store_rank[k]  = rank_t'(store_sum);
      int_sum        = int_sum + count_t'(need_i[k].int_dst);
      fp_sum         = fp_sum + count_t'(HAS_FP && need_i[k].fp_dst);
      load_sum       = load_sum + count_t'(need_i[k].load);
      store_sum      = store_sum + count_t'(need_i[k].store);
      int_upto[k]    = int_sum;
      fp_upto[k]     = fp_sum;
      load_upto[k]   = load_sum;
      store_upto[k]  = store_sum;
      queued_sum     = queued_sum + count_t'(uses_queue[k] != '0);
      queued_upto[k] = queued_sum;
      for (int q = 0; q < NUM_IQ; q++) begin
        queue_rank[k][q] = rank_t'(queue_sum[q]);
        queue_sum[q]     = queue_sum[q] + count_t'(uses_queue[k][q]);
        queue_upto[k][q] = queue_sum[q];
      end
    end
  end

  // Check each slot against the room left by the older slots. A branch or
  // jump needs a free LQ and SQ entry behind the older slots, so that no
  // squash point is younger than a full LQ or SQ. The tails restored by a
  // mispredict are indices without the wrap bit, and this keeps them
  // unambiguous.
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      slot_ok[k] = need_i[k].valid && rob_room_i[k] &&
                   (!need_i[k].int_dst || int_room[int_rank[k]]) &&
                   (!(HAS_FP && need_i[k].fp_dst) || fp_room[fp_rank[k]]) &&
                   (!(need_i[k].load || branch[k]) || lq_room_i[load_rank[k]]) &&
                   (!(need_i[k].store || branch[k]) || sq_room_i[store_rank[k]]);
      for (int q = 0; q < NUM_IQ; q++) begin
        slot_ok[k] = slot_ok[k] && (!uses_queue[k][q] || iq_room_i[q][queue_rank[k][q]]);
      end
    end
  end

  // Cut before a second checkpoint and after a serializing uop
  always_comb begin
    logic ckpt_seen;
    logic prefix;
    ckpt_seen = need_i[0].ckpt;
    prefix    = slot_ok[0];
    fit[0]    = prefix;
    for (int k = 1; k < RENAME_WIDTH; k++) begin
      prefix    = prefix && slot_ok[k] && !need_i[k-1].serialize && !(need_i[k].ckpt && ckpt_seen);
      fit[k]    = prefix;
      ckpt_seen = ckpt_seen || need_i[k].ckpt;
    end
  end

  // Select the sums of the last admitted slot
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      last[k] = fit[k] && ((k == RENAME_WIDTH - 1) || !fit[(k+1)%RENAME_WIDTH]);
    end
  end

  always_comb begin
    count_o     = '0;
    int_regs_o  = '0;
    fp_regs_o   = '0;
    loads_o     = '0;
    stores_o    = '0;
    iq_count_o  = '0;
    queued_o    = '0;
    serialize_o = 1'b0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (last[k]) begin
        count_o    = count_o | count_t'(k + 1);
        int_regs_o = int_regs_o | int_upto[k];
        fp_regs_o  = fp_regs_o | fp_upto[k];
        loads_o    = loads_o | load_upto[k];
        stores_o   = stores_o | store_upto[k];
        queued_o   = queued_o | queued_upto[k];
        for (int q = 0; q < NUM_IQ; q++) begin
          iq_count_o[q] = iq_count_o[q] | queue_upto[k][q];
        end
      end
      serialize_o = serialize_o || (fit[k] && need_i[k].serialize);
    end
  end

  assign fit_o = fit;

  // Queues whose room refused the first slot left out of the group
  always_comb begin
    logic older_fit;
    older_fit = 1'b1;
    short_o   = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (older_fit && !fit[k] && need_i[k].valid) begin
        for (int q = 0; q < NUM_IQ; q++) begin
          if (uses_queue[k][q] && !iq_room_i[q][queue_rank[k][q]]) begin
            short_o[q] = 1'b1;
          end
        end
      end
      older_fit = fit[k];
    end
  end

  // Check the prefix against its own limits
  `RKS_ASSERT_INV(a_admit_prefix, fit == RENAME_WIDTH'((1 << count_o) - 1))
  `RKS_ASSERT_INV(a_admit_int, int_regs_o <= int_limit_i)
  `RKS_ASSERT_INV(a_admit_last, (last & (last - 1'b1)) == '0)

endmodule
