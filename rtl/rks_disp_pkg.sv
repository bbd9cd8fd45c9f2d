// Dispatch internal types

package rks_disp_pkg;
  import rks_pkg::*;

  localparam int unsigned AVAIL_MAX = 2 * RENAME_WIDTH;
  localparam int unsigned AVAIL_W = $clog2(AVAIL_MAX + 1);
  localparam int unsigned LEFT_W = ((ROB_CNT_W > IQ_CNT_W) ? ROB_CNT_W : IQ_CNT_W) + 2;

  typedef logic [RENAME_WIDTH-1:0] room_t;
  typedef logic [GRP_CNT_W-1:0] count_t;
  typedef logic [AVAIL_W-1:0] avail_t;
  typedef logic signed [LEFT_W-1:0] left_t;
  typedef logic [LQ_IDX_W:0] lq_ptr_t;
  typedef logic [SQ_IDX_W:0] sq_ptr_t;

  // Entries left under a limit, saturated to what two groups can use
  function automatic avail_t avail_of(left_t left);
    if (left <= 0) begin
      return '0;
    end
    if (left >= left_t'(AVAIL_MAX)) begin
      return avail_t'(AVAIL_MAX);
    end
    return avail_t'(left);
  endfunction

  // Room as a thermometer code after a group takes sub entries
  function automatic room_t room_after(avail_t avail, count_t sub);
    room_t room;
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      room[j] = {1'b0, avail} > ({1'b0, avail_t'(sub)} + (AVAIL_W + 1)'(j));
    end
    return room;
  endfunction

endpackage
