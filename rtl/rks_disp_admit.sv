// Head-group admission of one thread

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_disp_admit
  import rks_pkg::*;
(
    input  logic                                       clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rb_need_t [RENAME_WIDTH-1:0]                need_i,
    input  logic     [   GRP_CNT_W-1:0]                rob_room_i,
    input  logic     [   GRP_CNT_W-1:0]                int_limit_i,
    input  logic     [   GRP_CNT_W-1:0]                fp_limit_i,
    input  logic     [      NUM_IQ-1:0][GRP_CNT_W-1:0] iq_room_i,
    input  logic     [   GRP_CNT_W-1:0]                lq_room_i,
    input  logic     [   GRP_CNT_W-1:0]                sq_room_i,
    input  logic                                       int1_first_i,
    output logic     [   GRP_CNT_W-1:0]                count_o,
    output logic     [   GRP_CNT_W-1:0]                int_regs_o,
    output logic     [   GRP_CNT_W-1:0]                fp_regs_o,
    output logic     [      NUM_IQ-1:0][GRP_CNT_W-1:0] iq_count_o,
    output logic     [   GRP_CNT_W-1:0]                loads_o,
    output logic     [   GRP_CNT_W-1:0]                stores_o,
    output logic                                       serialize_o,
    output port_e    [RENAME_WIDTH-1:0]                port_o
);

  localparam int unsigned NumAnyPorts = 3;

  logic  [RENAME_WIDTH-1:0]                in_queue;
  iq_e   [RENAME_WIDTH-1:0]                queue;
  logic  [RENAME_WIDTH-1:0]                fit;
  port_e [ NumAnyPorts-1:0]                any_order;
  logic  [   GRP_CNT_W-1:0]                any_seen;
  logic  [   GRP_CNT_W-1:0]                int_sum;
  logic  [   GRP_CNT_W-1:0]                fp_sum;
  logic  [   GRP_CNT_W-1:0]                load_sum;
  logic  [   GRP_CNT_W-1:0]                store_sum;
  logic  [      NUM_IQ-1:0][GRP_CNT_W-1:0] iq_sum;
  logic                                    ckpt_seen;
  logic                                    fits_all;
  logic                                    prefix_fits;

  // Order of the three ALU ports for plain ALU uops
  always_comb begin
    if (int1_first_i) begin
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
    any_seen = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      in_queue[k] = 1'b1;
      queue[k]    = IQ_INT0;
      port_o[k]   = PORT_ALU0;
      unique case (need_i[k].steer)
        STEER_ALU0: begin
          port_o[k] = PORT_ALU0;
        end
        STEER_ALU2: begin
          port_o[k] = PORT_ALU2;
          queue[k]  = IQ_INT1;
        end
        STEER_ANY: begin
          port_o[k] = any_order[(any_seen==GRP_CNT_W'(NumAnyPorts))?0 : any_seen];
          queue[k]  = (port_o[k] == PORT_ALU2) ? IQ_INT1 : IQ_INT0;
          any_seen  = any_seen + 1'b1;
        end
        STEER_MEM: begin
          port_o[k] = (need_i[k].store && !need_i[k].load) ? PORT_STORE : PORT_LOAD;
          queue[k]  = IQ_MEM;
        end
        STEER_FP0: begin
          port_o[k]   = PORT_FP0;
          queue[k]    = IQ_FP;
          in_queue[k] = HAS_FP;
        end
        STEER_FP1: begin
          port_o[k]   = PORT_FP1;
          queue[k]    = IQ_FP;
          in_queue[k] = HAS_FP;
        end
        default: begin
          in_queue[k] = 1'b0;
        end
      endcase
    end
  end

  // Grow the prefix while every resource still fits
  always_comb begin
    int_sum   = '0;
    fp_sum    = '0;
    load_sum  = '0;
    store_sum = '0;
    iq_sum    = '0;
    ckpt_seen = 1'b0;
    prefix_fits = 1'b1;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      int_sum = int_sum + GRP_CNT_W'(need_i[k].int_dst);
      fp_sum = fp_sum + GRP_CNT_W'(HAS_FP && need_i[k].fp_dst);
      load_sum = load_sum + GRP_CNT_W'(need_i[k].load);
      store_sum = store_sum + GRP_CNT_W'(need_i[k].store);
      fits_all  = need_i[k].valid &&
                  (GRP_CNT_W'(k + 1) <= rob_room_i) &&
                  (int_sum <= int_limit_i) &&
                  (fp_sum <= fp_limit_i) &&
                  (load_sum <= lq_room_i) &&
                  (store_sum <= sq_room_i);
      for (int q = 0; q < NUM_IQ; q++) begin
        if (in_queue[k] && (queue[k] == iq_e'(q))) begin
          iq_sum[q] = iq_sum[q] + 1'b1;
        end
        fits_all = fits_all && (iq_sum[q] <= iq_room_i[q]);
      end

      // Cut before a second checkpoint and after a serializing uop
      if (k > 0) begin
        fits_all = fits_all && prefix_fits && !need_i[k-1].serialize &&
                   !(need_i[k].ckpt && ckpt_seen);
      end
      fit[k]      = fits_all;
      prefix_fits = fits_all;
      ckpt_seen   = ckpt_seen || need_i[k].ckpt;
    end
  end

  // Sum what the admitted prefix takes
  always_comb begin
    count_o     = '0;
    int_regs_o  = '0;
    fp_regs_o   = '0;
    loads_o     = '0;
    stores_o    = '0;
    iq_count_o  = '0;
    serialize_o = 1'b0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (fit[k]) begin
        count_o     = count_o + 1'b1;
        int_regs_o  = int_regs_o + GRP_CNT_W'(need_i[k].int_dst);
        fp_regs_o   = fp_regs_o + GRP_CNT_W'(HAS_FP && need_i[k].fp_dst);
        loads_o     = loads_o + GRP_CNT_W'(need_i[k].load);
        stores_o    = stores_o + GRP_CNT_W'(need_i[k].store);
        serialize_o = serialize_o || need_i[k].serialize;
        for (int q = 0; q < NUM_IQ; q++) begin
          if (in_queue[k] && (queue[k] == iq_e'(q))) begin
            iq_count_o[q] = iq_count_o[q] + 1'b1;
          end
        end
      end
    end
  end

  // Check the prefix against its own limits
  `RKS_ASSERT_INV(a_admit_prefix, fit == RENAME_WIDTH'((1 << count_o) - 1))
  `RKS_ASSERT_INV(a_admit_int, int_regs_o <= int_limit_i)
  `RKS_ASSERT_INV(a_admit_rob, count_o <= rob_room_i)

endmodule
