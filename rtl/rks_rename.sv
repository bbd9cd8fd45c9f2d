// Rename buffers, speculative maps and RN0/RN1

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_rename
  import rks_pkg::*;
(
    input  logic                                             clk_i,
    // Assertions sample the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [RENAME_WIDTH-1:0]                   dec_valid_i,
    input  dec_uop_t    [RENAME_WIDTH-1:0]                   dec_uop_i,
    output logic        [ NUM_THREADS-1:0][    RB_CNT_W-1:0] dec_credit_o,
    output rb_need_t    [ NUM_THREADS-1:0][RENAME_WIDTH-1:0] rb_need_o,
    input  pick_t                                            pick_i,
    input  tmask_t                                           pick_thread_i,
    input  preg_t       [RENAME_WIDTH-1:0]                   fl_int_head_i,
    input  preg_t       [RENAME_WIDTH-1:0]                   fl_fp_head_i,
    output logic        [   GRP_CNT_W-1:0]                   fl_int_pop_o,
    output logic        [   GRP_CNT_W-1:0]                   fl_fp_pop_o,
    output preg_alloc_t [RENAME_WIDTH-1:0]                   alloc_o,
    input  robid_t      [ NUM_THREADS-1:0]                   rob_tail_i,
    input  part_t       [ NUM_THREADS-1:0]                   part_i,
    input  lq_idx_t     [ NUM_THREADS-1:0]                   lq_tail_i,
    input  sq_idx_t     [ NUM_THREADS-1:0]                   sq_tail_i,
    input  tmask_t                                           sq_any_i,
    input  tmask_t                                           ckpt_avail_i,
    input  ckpt_id_t                                         ckpt_next_id_i,
    output ckpt_take_t                                       ckpt_take_o,
    output rn1_sum_t                                         rn1_sum_o,
    output rn_uop_t     [RENAME_WIDTH-1:0]                   ds_uop_o,
    // The squash is applied to whole threads here, so only valid and tid are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  squash_t                                          squash_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  restore_t                                         restore_i,
    input  walk_t       [  WALK_WIDTH-1:0]                   walk_i,
    input  map_copy_t                                        map_copy_i
);

  localparam int unsigned SlotW = $clog2(RENAME_WIDTH);
  localparam int unsigned NumSrc = 3;
  localparam int unsigned PtrW = $clog2(RB_DEPTH);

  typedef logic [SlotW-1:0] slot_t;

  // Map read; integer register 0 and unrenamed registers read as 0
  function automatic preg_t map_read(int_map_t int_map, fp_map_t fp_map, reg_class_e rclass,
                                     areg_idx_t idx);
    preg_t preg;
    preg = '0;
    if (rclass == RC_FP) begin
      if (HAS_FP) begin
        preg = fp_map[idx];
      end
    end else begin
      for (int e = 0; e < NUM_AREG_INT; e++) begin
        if (idx == areg_idx_t'(e + 1)) begin
          preg = int_map[e];
        end
      end
    end
    return preg;
  endfunction

  // True when an older uop of the group writes the register
  function automatic logic writes_areg(logic int_dst, logic fp_dst, areg_idx_t dst_idx,
                                       areg_t areg);
    return areg.valid && (areg.idx == dst_idx) &&
           (((areg.rclass == RC_INT) && int_dst) || ((areg.rclass == RC_FP) && fp_dst));
  endfunction

  // Physical source; x0, and FP in a build without FP, read as no operand
  function automatic pr_t src_preg(areg_t src, logic in_group, preg_t group_preg, preg_t map_preg);
    pr_t pr;
    pr.valid  = src.valid && ((src.rclass == RC_FP) ? HAS_FP : (src.idx != '0));
    pr.rclass = src.rclass;
    pr.preg   = in_group ? group_preg : map_preg;
    return pr;
  endfunction

  // ---------------------------------------------------------------------------
  // Rename buffers and maps
  // ---------------------------------------------------------------------------
  areg_t     [ NUM_THREADS-1:0][RENAME_WIDTH-1:0][NumSrc-1:0] head_src;
  areg_t     [ NUM_THREADS-1:0][RENAME_WIDTH-1:0]             head_dst;
  dec_uop_t  [ NUM_THREADS-1:0][    RB_DEPTH-1:0]             buf_entry;
  logic      [ NUM_THREADS-1:0][        PtrW-1:0]             buf_head;
  rb_need_t  [ NUM_THREADS-1:0][RENAME_WIDTH-1:0]             head_need;
  logic      [ NUM_THREADS-1:0][    RB_CNT_W-1:0]             rb_count;
  logic      [ NUM_THREADS-1:0]                               drop;
  logic      [ NUM_THREADS-1:0]                               take;
  logic                                                       pick_discard;

  int_map_t  [ NUM_THREADS-1:0]                               int_map;
  fp_map_t   [ NUM_THREADS-1:0]                               fp_map;
  int_map_t  [ NUM_THREADS-1:0]                               int_view;
  fp_map_t   [ NUM_THREADS-1:0]                               fp_view;

  logic                                                       rn1_valid_q;
  tid_t                                                       rn1_tid_q;
  logic      [RENAME_WIDTH-1:0]                               rn1_int_alloc;
  logic      [RENAME_WIDTH-1:0]                               rn1_fp_alloc;
  areg_idx_t [RENAME_WIDTH-1:0]                               rn1_dst_idx;
  preg_t     [RENAME_WIDTH-1:0]                               rn1_new_preg;
  logic                                                       rn1_kill;
  logic                                                       rn1_live;

  // Drop a squashed thread's buffer and slots, discard its pick. The take
  // reads the one-hot pick, because decoding the thread number would add a
  // compare after the pick in front of the buffer's large fanout.
  assign pick_discard = (pick_thread_i & drop) != '0;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    assign drop[t] = squash_i.valid && (squash_i.tid == tid_t'(t));
    assign take[t] = pick_thread_i[t] && !drop[t];

    rks_rename_buffer #(
        .THREAD(t)
    ) u_buffer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .dec_valid_i (dec_valid_i),
        .dec_uop_i   (dec_uop_i),
        .drop_i      (drop[t]),
        .take_i      (take[t]),
        .take_count_i(pick_i.count),
        .head_src_o  (head_src[t]),
        .head_dst_o  (head_dst[t]),
        .entry_uop_o (buf_entry[t]),
        .head_o      (buf_head[t]),
        .head_need_o (head_need[t]),
        .count_o     (rb_count[t]),
        .credit_o    (dec_credit_o[t])
    );

    // The RN0 bypass view ignores the squash to keep it off the pick path.
    // rks_disp makes no pick of a thread in its squash cycle.
    rks_rename_map #(
        .THREAD(t)
    ) u_map (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .copy_i       (map_copy_i),
        .restore_i    (restore_i),
        .walk_i       (walk_i),
        .rn1_view_i   (rn1_valid_q && (rn1_tid_q == tid_t'(t))),
        .rn1_write_i  (rn1_live && (rn1_tid_q == tid_t'(t))),
        .rn1_int_dst_i(rn1_int_alloc),
        .rn1_fp_dst_i (rn1_fp_alloc),
        .rn1_areg_i   (rn1_dst_idx),
        .rn1_preg_i   (rn1_new_preg),
        .int_map_o    (int_map[t]),
        .fp_map_o     (fp_map[t]),
        .int_view_o   (int_view[t]),
        .fp_view_o    (fp_view[t])
    );
  end

  assign rb_need_o = head_need;

  // ---------------------------------------------------------------------------
  // RN0: map reads and group dependencies of every thread's head
  // ---------------------------------------------------------------------------
  preg_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0][NumSrc-1:0] rn0_src_preg;
  logic  [NUM_THREADS-1:0][RENAME_WIDTH-1:0][NumSrc-1:0] rn0_src_dep;
  slot_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0][NumSrc-1:0] rn0_src_prod;
  preg_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0]             rn0_old_preg;
  logic  [NUM_THREADS-1:0][RENAME_WIDTH-1:0]             rn0_old_dep;
  slot_t [NUM_THREADS-1:0][RENAME_WIDTH-1:0]             rn0_old_prod;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_rn0
    for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_uop
      areg_t [NumSrc-1:0] src;

      assign src = head_src[t][k];

      // Read sources and the old destination
      for (genvar j = 0; j < NumSrc; j++) begin : g_src
        assign rn0_src_preg[t][k][j] = map_read(int_view[t], fp_view[t], src[j].rclass, src[j].idx);
      end
      assign rn0_old_preg[t][k] = map_read(
          int_view[t], fp_view[t], head_dst[t][k].rclass, head_dst[t][k].idx
      );

      // Find the youngest older writer in the group
      always_comb begin
        rn0_src_dep[t][k]  = '0;
        rn0_src_prod[t][k] = '0;
        rn0_old_dep[t][k]  = 1'b0;
        rn0_old_prod[t][k] = '0;
        for (int m = 0; m < k; m++) begin
          for (int j = 0; j < NumSrc; j++) begin
            if (writes_areg(
                    head_need[t][m].int_dst, head_need[t][m].fp_dst, head_dst[t][m].idx, src[j]
                )) begin
              rn0_src_dep[t][k][j]  = 1'b1;
              rn0_src_prod[t][k][j] = slot_t'(m);
            end
          end
          if (writes_areg(
                  head_need[t][m].int_dst,
                  head_need[t][m].fp_dst,
                  head_dst[t][m].idx,
                  head_dst[t][k]
              )) begin
            rn0_old_dep[t][k]  = 1'b1;
            rn0_old_prod[t][k] = slot_t'(m);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RN0 to RN1 register, the pick selects the thread last
  // ---------------------------------------------------------------------------
  logic                                    rn1_valid_d;
  logic     [RENAME_WIDTH-1:0]             rn1_uv_q;
  logic     [RENAME_WIDTH-1:0]             rn1_uv_d;
  logic     [        PtrW-1:0]             rn1_head_q;
  areg_t    [RENAME_WIDTH-1:0][NumSrc-1:0] rn1_src_q;
  areg_t    [RENAME_WIDTH-1:0]             rn1_dst_q;
  rb_need_t [RENAME_WIDTH-1:0]             rn1_need_q;
  port_e    [RENAME_WIDTH-1:0]             rn1_port_q;
  preg_t    [RENAME_WIDTH-1:0][NumSrc-1:0] rn1_src_preg_q;
  logic     [RENAME_WIDTH-1:0][NumSrc-1:0] rn1_src_dep_q;
  slot_t    [RENAME_WIDTH-1:0][NumSrc-1:0] rn1_src_prod_q;
  preg_t    [RENAME_WIDTH-1:0]             rn1_old_preg_q;
  logic     [RENAME_WIDTH-1:0]             rn1_old_dep_q;
  slot_t    [RENAME_WIDTH-1:0]             rn1_old_prod_q;

  assign rn1_valid_d = pick_i.valid && !pick_discard;

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      rn1_uv_d[k] = pick_i.count > GRP_CNT_W'(k);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rn1_valid_q <= 1'b0;
      rn1_tid_q   <= '0;
      rn1_uv_q    <= '0;
    end else begin
      rn1_valid_q <= rn1_valid_d;
      if (rn1_valid_d) begin
        rn1_tid_q <= pick_i.tid;
        rn1_uv_q  <= rn1_uv_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rn1_valid_d) begin
      rn1_head_q     <= buf_head[pick_i.tid];
      rn1_src_q      <= head_src[pick_i.tid];
      rn1_dst_q      <= head_dst[pick_i.tid];
      rn1_need_q     <= head_need[pick_i.tid];
      rn1_port_q     <= pick_i.port;
      rn1_src_preg_q <= rn0_src_preg[pick_i.tid];
      rn1_src_dep_q  <= rn0_src_dep[pick_i.tid];
      rn1_src_prod_q <= rn0_src_prod[pick_i.tid];
      rn1_old_preg_q <= rn0_old_preg[pick_i.tid];
      rn1_old_dep_q  <= rn0_old_dep[pick_i.tid];
      rn1_old_prod_q <= rn0_old_prod[pick_i.tid];
    end
  end

  // ---------------------------------------------------------------------------
  // RN1: pop, fix-up, ids and checkpoint
  // ---------------------------------------------------------------------------
  logic     [   GRP_CNT_W-1:0] int_pos    [RENAME_WIDTH+1];
  logic     [   GRP_CNT_W-1:0] fp_pos     [RENAME_WIDTH+1];
  logic     [   GRP_CNT_W-1:0] load_pos   [RENAME_WIDTH+1];
  logic     [   GRP_CNT_W-1:0] store_pos  [RENAME_WIDTH+1];
  logic     [RENAME_WIDTH-1:0] rn1_ckpt;
  slot_t                       ckpt_slot;
  part_t                       part;
  robid_t                      tail;
  robid_t   [RENAME_WIDTH-1:0] robid;
  lq_idx_t  [RENAME_WIDTH-1:0] lq_idx;
  sq_idx_t  [RENAME_WIDTH-1:0] sq_idx;
  logic                        ckpt_avail;
  rn_uop_t  [RENAME_WIDTH-1:0] ds_d;
  logic     [RENAME_WIDTH-1:0] ds_valid_d;
  logic     [RENAME_WIDTH-1:0] ds_valid_q;
  rn_uop_t  [RENAME_WIDTH-1:0] ds_q;

  // Read the wide payload of the RN1 group straight from the rename buffer. The
  // entries are still intact, because their credits return in this cycle and
  // the slots bought with them are written only at its end.
  // Sources and destination come from the RN1 register instead
  /* verilator lint_off UNUSEDSIGNAL */
  dec_uop_t [RENAME_WIDTH-1:0] rn1_uop;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      rn1_uop[k] = buf_entry[rn1_tid_q][rn1_head_q+PtrW'(k)];
    end
  end

  // Drop a group whose thread is squashed in this cycle from DS and the map
  // at the edge. Its pops, allocations, take and summary are still driven,
  // and their owners ignore them at the same edge.
  assign rn1_kill = squash_i.valid && (squash_i.tid == rn1_tid_q);
  assign rn1_live = rn1_valid_q && !rn1_kill;

  // Count destinations, loads and stores ahead of each slot
  always_comb begin
    int_pos[0]   = '0;
    fp_pos[0]    = '0;
    load_pos[0]  = '0;
    store_pos[0] = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      rn1_int_alloc[k] = rn1_uv_q[k] && rn1_need_q[k].int_dst;
      rn1_fp_alloc[k]  = rn1_uv_q[k] && rn1_need_q[k].fp_dst;
      rn1_ckpt[k]      = rn1_uv_q[k] && rn1_need_q[k].ckpt;
      rn1_dst_idx[k]   = rn1_dst_q[k].idx;
      int_pos[k+1]     = int_pos[k] + GRP_CNT_W'(rn1_int_alloc[k]);
      fp_pos[k+1]      = fp_pos[k] + GRP_CNT_W'(rn1_fp_alloc[k]);
      load_pos[k+1]    = load_pos[k] + GRP_CNT_W'(rn1_uv_q[k] && rn1_need_q[k].load);
      store_pos[k+1]   = store_pos[k] + GRP_CNT_W'(rn1_uv_q[k] && rn1_need_q[k].store);
    end
  end

  // Take registers from the free-list heads in group order
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (rn1_fp_alloc[k]) begin
        rn1_new_preg[k] = fl_fp_head_i[fp_pos[k][SlotW-1:0]];
      end else begin
        rn1_new_preg[k] = fl_int_head_i[int_pos[k][SlotW-1:0]];
      end
    end
  end

  assign fl_int_pop_o = rn1_valid_q ? int_pos[RENAME_WIDTH] : '0;
  assign fl_fp_pop_o = (rn1_valid_q && HAS_FP) ? fp_pos[RENAME_WIDTH] : '0;

  // Assign ROB ids and queue indices
  assign part = part_i[rn1_tid_q];
  assign tail = rob_tail_i[rn1_tid_q];
  assign ckpt_avail = ckpt_avail_i[rn1_tid_q];

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      robid[k]  = part.base | ((tail + robid_t'(k)) & part.mask);
      lq_idx[k] = lq_tail_i[rn1_tid_q] + lq_idx_t'(load_pos[k]);
      sq_idx[k] = sq_tail_i[rn1_tid_q] + sq_idx_t'(store_pos[k]);
    end
  end

  // Locate the checkpointing branch
  always_comb begin
    ckpt_slot = '0;
    for (int k = RENAME_WIDTH - 1; k >= 0; k--) begin
      if (rn1_ckpt[k]) begin
        ckpt_slot = slot_t'(k);
      end
    end
  end

  // Build the renamed uops
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      ds_valid_d[k]      = rn1_live && rn1_uv_q[k];
      ds_d[k]            = '0;
      ds_d[k].valid      = ds_valid_d[k];
      ds_d[k].tid        = rn1_tid_q;
      ds_d[k].robid      = robid[k];
      ds_d[k].pc         = rn1_uop[k].pc;
      ds_d[k].rvc        = rn1_uop[k].rvc;
      ds_d[k].insn       = rn1_uop[k].insn;
      ds_d[k].uclass     = rn1_uop[k].uclass;
      ds_d[k].op         = rn1_uop[k].op;
      ds_d[k].word       = rn1_uop[k].word;
      ds_d[k].size       = rn1_uop[k].size;
      ds_d[k].usign      = rn1_uop[k].usign;
      ds_d[k].rm         = rn1_uop[k].rm;
      ds_d[k].port       = rn1_port_q[k];
      ds_d[k].imm_valid  = rn1_uop[k].imm_valid;
      ds_d[k].imm        = rn1_uop[k].imm;
      ds_d[k].pred_npc   = rn1_uop[k].pred_npc;
      ds_d[k].exc_valid  = rn1_uop[k].exc_valid;
      ds_d[k].exc_cause  = rn1_uop[k].exc_cause;
      ds_d[k].serialize  = rn1_uop[k].serialize;
      ds_d[k].lq_idx     = lq_idx[k];
      ds_d[k].sq_idx     = sq_idx[k];
      ds_d[k].sq_any     = sq_any_i[rn1_tid_q] || (store_pos[k] != '0);
      ds_d[k].ckpt_valid = rn1_ckpt[k] && ckpt_avail;
      ds_d[k].ckpt_id    = ckpt_next_id_i;
      ds_d[k].ckpt_none  = rn1_ckpt[k] && !ckpt_avail;

      // Fix up sources produced inside the group
      for (int j = 0; j < NumSrc; j++) begin
        ds_d[k].src_in_group[j] = rn1_src_dep_q[k][j];
      end
      ds_d[k].psrc1 = src_preg(
        rn1_src_q[k][0],
        rn1_src_dep_q[k][0],
        rn1_new_preg[rn1_src_prod_q[k][0]],
        rn1_src_preg_q[k][0]
      );
      ds_d[k].psrc2 = src_preg(
        rn1_src_q[k][1],
        rn1_src_dep_q[k][1],
        rn1_new_preg[rn1_src_prod_q[k][1]],
        rn1_src_preg_q[k][1]
      );
      ds_d[k].psrc3 = src_preg(
        rn1_src_q[k][2],
        rn1_src_dep_q[k][2],
        rn1_new_preg[rn1_src_prod_q[k][2]],
        rn1_src_preg_q[k][2]
      );

      // Destination and its previous mapping
      ds_d[k].pdst = '{
          valid: rn1_int_alloc[k] || rn1_fp_alloc[k],
          rclass: rn1_dst_q[k].rclass,
          preg: rn1_new_preg[k]
      };
      ds_d[k].pdst_old = rn1_old_dep_q[k] ? rn1_new_preg[rn1_old_prod_q[k]] : rn1_old_preg_q[k];
      ds_d[k].adst = rn1_dst_q[k];
      ds_d[k].adst.valid = rn1_int_alloc[k] || rn1_fp_alloc[k];
    end
  end

  // Report allocations, pops and the group summary
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      alloc_o[k] = '{
          valid: rn1_valid_q && (rn1_int_alloc[k] || rn1_fp_alloc[k]),
          tid: rn1_tid_q,
          rclass: rn1_fp_alloc[k] ? RC_FP : RC_INT,
          preg: rn1_new_preg[k]
      };
    end
  end

  assign rn1_sum_o = '{
          valid: rn1_valid_q,
          tid: rn1_tid_q,
          count: GRP_CNT_W'($countones(rn1_uv_q)),
          loads: load_pos[RENAME_WIDTH],
          stores: store_pos[RENAME_WIDTH]
      };

  // Capture the map after the branch's own rename
  int_map_t ckpt_int_map;
  fp_map_t  ckpt_fp_map;

  always_comb begin
    ckpt_int_map = int_map[rn1_tid_q];
    ckpt_fp_map  = fp_map[rn1_tid_q];
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (slot_t'(k) <= ckpt_slot) begin
        for (int e = 0; e < NUM_AREG_INT; e++) begin
          if (rn1_int_alloc[k] && (rn1_dst_idx[k] == areg_idx_t'(e + 1))) begin
            ckpt_int_map[e] = rn1_new_preg[k];
          end
        end
        for (int e = 0; e < NUM_AREG_FP; e++) begin
          if (HAS_FP && rn1_fp_alloc[k] && (rn1_dst_idx[k] == areg_idx_t'(e))) begin
            ckpt_fp_map[e] = rn1_new_preg[k];
          end
        end
      end
    end
  end

  always_comb begin
    ckpt_take_o          = '0;
    ckpt_take_o.valid    = rn1_valid_q && (rn1_ckpt != '0) && ckpt_avail;
    ckpt_take_o.tid      = rn1_tid_q;
    ckpt_take_o.int_map  = ckpt_int_map;
    ckpt_take_o.fp_map   = ckpt_fp_map;
    ckpt_take_o.robid    = robid[ckpt_slot];
    ckpt_take_o.rob_tail = part.base | ((robid[ckpt_slot] + robid_t'(1)) & part.mask);
    ckpt_take_o.lq_tail  = lq_idx[ckpt_slot] + lq_idx_t'(rn1_need_q[ckpt_slot].load);
    ckpt_take_o.sq_tail  = sq_idx[ckpt_slot] + sq_idx_t'(rn1_need_q[ckpt_slot].store);
    ckpt_take_o.slot     = ckpt_slot;
  end

  // ---------------------------------------------------------------------------
  // DS register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_valid_q <= '0;
    end else begin
      ds_valid_q <= ds_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rn1_live) begin
      ds_q <= ds_d;
    end
  end

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      ds_uop_o[k]       = ds_q[k];
      ds_uop_o[k].valid = ds_valid_q[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [GRP_CNT_W-1:0] pick_int_regs;
  logic [GRP_CNT_W-1:0] pick_fp_regs;
  logic [GRP_CNT_W-1:0] pick_ckpts;

  always_comb begin
    pick_int_regs = '0;
    pick_fp_regs  = '0;
    pick_ckpts    = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (pick_i.count > GRP_CNT_W'(k)) begin
        pick_int_regs = pick_int_regs + GRP_CNT_W'(head_need[pick_i.tid][k].int_dst);
        pick_fp_regs  = pick_fp_regs + GRP_CNT_W'(head_need[pick_i.tid][k].fp_dst);
        pick_ckpts    = pick_ckpts + GRP_CNT_W'(head_need[pick_i.tid][k].ckpt);
      end
    end
  end

  `RKS_ASSERT_INV(a_pick_count_le_buffer,
                  !pick_i.valid || ((32)'(pick_i.count) <= (32)'(rb_count[pick_i.tid])))
  `RKS_ASSERT_INV(a_pick_thread, pick_thread_i == (tmask_t'(pick_i.valid) << pick_i.tid))
  `RKS_ASSERT_INV(a_pick_width, !pick_i.valid || (pick_i.count <= GRP_CNT_W'(RENAME_WIDTH)))
  `RKS_ASSERT_INV(a_pick_int_regs, !pick_i.valid || (pick_i.int_regs == pick_int_regs))
  `RKS_ASSERT_INV(a_pick_fp_regs, !pick_i.valid || (pick_i.fp_regs == pick_fp_regs))
  `RKS_ASSERT_INV(a_pick_one_ckpt, !pick_i.valid || (pick_ckpts <= GRP_CNT_W'(1)))
  `RKS_ASSERT_INV(a_rn1_one_ckpt, !rn1_valid_q || ($countones(rn1_ckpt) <= 1))
  `RKS_ASSERT_INV(a_restore_with_squash,
                  !restore_i.valid || (squash_i.valid && (squash_i.tid == restore_i.tid)))
  `RKS_ASSERT_INV(a_copy_with_squash,
                  !map_copy_i.valid || (squash_i.valid && (squash_i.tid == map_copy_i.tid)))

  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_chk_uop
    `RKS_ASSERT_INV(
        a_no_x0_alloc,
        !(alloc_o[k].valid && (alloc_o[k].rclass == RC_INT)) || (rn1_dst_q[k].idx != '0))
  end

  // Check register numbers where fewer than 31 are renamed
  if (NUM_AREG_INT < 31) begin : g_chk_range
    for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_slot
      `RKS_ASSERT_INV(a_int_areg_in_range,
                      !(dec_valid_i[k] && dec_uop_i[k].dst.valid &&
                        (dec_uop_i[k].dst.rclass == RC_INT)) ||
                      ((32)'(dec_uop_i[k].dst.idx) <= NUM_AREG_INT))
    end
  end

  // Branches renamed without a checkpoint. A checkpoint available to another thread shows
  // that the pool is not empty. No checkpoint available to any thread means an empty pool
  // only where the per-thread limits add up to the pool or more.
  `RKS_COVER(c_ckpt_thread_limit,
             rn1_live && (rn1_ckpt != '0) && !ckpt_avail && (ckpt_avail_i != '0))
  `RKS_COVER(
      c_ckpt_pool_empty,
      rn1_live && (rn1_ckpt != '0) && (ckpt_avail_i == '0) && (NUM_THREADS * CKPT_PER_THREAD >= NUM_CKPT))

  for (genvar k = 0; k < WALK_WIDTH; k++) begin : g_chk_walk
    `RKS_ASSERT_INV(a_walk_not_renaming,
                    !walk_i[k].valid ||
                    !((rn1_live && (rn1_tid_q == walk_i[k].tid)) ||
                      (pick_i.valid && !pick_discard && (pick_i.tid == walk_i[k].tid))))
  end

endmodule
