// Committed register maps of one class

`include "rks_defines.svh"
`include "rks_assert.svh"

module rks_rob_cmap
  import rks_pkg::*;
#(
    parameter int unsigned NUM_AREG   = NUM_AREG_INT,
    parameter int unsigned FIRST_AREG = 1,
    parameter reg_class_e  RCLASS     = RC_INT
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  commit_t [COMMIT_WIDTH-1:0]               retire_i,
    output preg_t   [ NUM_THREADS-1:0][NUM_AREG-1:0] map_o
);

  preg_t [NUM_THREADS-1:0][NUM_AREG-1:0] map_q;
  preg_t [NUM_THREADS-1:0][NUM_AREG-1:0] map_d;

  // Apply retirements in slot order so that the younger commit wins
  always_comb begin
    map_d = map_q;
    for (int s = 0; s < COMMIT_WIDTH; s++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int e = 0; e < NUM_AREG; e++) begin
          if (retire_i[s].valid && !retire_i[s].trap && retire_i[s].dst_valid &&
              (retire_i[s].tid == tid_t'(t)) && (retire_i[s].rclass == RCLASS) &&
              (retire_i[s].areg == areg_idx_t'(e + FIRST_AREG))) begin
            map_d[t][e] = retire_i[s].preg;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int e = 0; e < NUM_AREG; e++) begin
          map_q[t][e] <= preg_t'(t * NUM_AREG + e);
        end
      end
    end else begin
      map_q <= map_d;
    end
  end

  assign map_o = map_q;

endmodule
