// Rakvere-SMT testbench classes

`include "rks_defines.svh"

package rks_tb_pkg;
  import rks_pkg::*;

  // Reference model, ELF loader and decoder in C
  import "DPI-C" function void tb_dpi_program(
    input int tid,
    input string path
  );
  import "DPI-C" function int tb_dpi_reset(input int has_fp);
  import "DPI-C" function void tb_dpi_image(
    input int tid,
    output longint entry,
    output longint halt,
    output longint cold_start,
    output longint cold_end
  );
  import "DPI-C" function int tb_dpi_mem_ok(
    input longint addr,
    input int bytes
  );
  import "DPI-C" function longint tb_dpi_mem_read(
    input longint addr,
    input int bytes
  );
  import "DPI-C" function void tb_dpi_mem_write(
    input longint addr,
    input int bytes,
    input longint value
  );
  import "DPI-C" function int tb_dpi_is_clint(input longint addr);
  import "DPI-C" function int tb_dpi_fetch(
    input longint pc,
    output int rvc,
    output int insn,
    output int uclass,
    output int op,
    output int word,
    output int size,
    output int usign,
    output int rm,
    output int src1,
    output int src2,
    output int src3,
    output int dst,
    output int imm_valid,
    output int imm,
    output int exc_valid,
    output int exc_cause,
    output int serialize,
    output int ckpt_req
  );
  import "DPI-C" function void tb_dpi_step(
    input int tid,
    output longint pc,
    output int insn,
    output int uclass,
    output int trap,
    output longint cause,
    output int rd,
    output longint rd_value,
    output int rd_volatile,
    output int store,
    output longint store_addr,
    output int store_size,
    output longint store_data,
    output int done,
    output longint tohost_value,
    output int frd_valid,
    output int frd,
    output longint frd_value,
    output int fflags,
    output int fp_op,
    output int fp_rm
  );
  import "DPI-C" function longint tb_dpi_pc(input int tid);
  import "DPI-C" function int tb_dpi_irq_enabled(
    input int tid,
    input int code
  );
  import "DPI-C" function void tb_dpi_interrupt(
    input int tid,
    input int code
  );
  import "DPI-C" function void tb_dpi_set_x(
    input int tid,
    input int rd,
    input longint value
  );

  // FP arithmetic in C
  import "DPI-C" function int rks_fpu_dpi(
    input int op,
    input int dbl,
    input int rm,
    input int word,
    input int usign,
    input longint a,
    input longint b,
    input longint c,
    output longint result
  );
  import "DPI-C" function int tb_dpi_fpu_uses_rm(input int op);

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h004;
  localparam bit [11:0] REG_THREAD_EN = 12'h008;
  localparam bit [11:0] REG_WINDOW = 12'h00C;
  localparam bit [11:0] REG_TH_O = 12'h010;
  localparam bit [11:0] REG_TH_IH = 12'h014;
  localparam bit [11:0] REG_STATUS = 12'h018;
  localparam bit [11:0] REG_FREE = 12'h01C;
  localparam bit [11:0] REG_QUEUE_CAP = 12'h020;
  localparam bit [11:0] REG_CYCLE_LO = 12'h030;
  localparam bit [31:0] ID_VALUE = HAS_FP ? 32'h524B_0104 : 32'h524B_0002;

  // Model sizes
  localparam int MAX_ERRORS = 20;
  localparam int FE_QUEUE = 32;
  localparam int RAS_DEPTH = 8;
  localparam int RSP_PIPE = 8;
  localparam int MAX_FILLS = 64;
  localparam int MAX_PREG = 256;
  localparam int IRQ_HISTORY = 64;
  localparam longint unsigned CLINT_MSIP = 64'h0200_0000;
  localparam longint unsigned CLINT_MTIMECMP = 64'h0200_4000;

  // State counts kept by the units in simulation, copied by tb_top every cycle
  int unsigned unit_starved_mispredicts;
  int unsigned unit_reserve_full_cycles;
  int unsigned unit_squash_rn1_regs;

  // Admission state of rks_disp by RN0 cycle, written by the probe in tb_top
  // for the idle cycles of the rename trace and read by the rename-loss check
  localparam int ADMIT_PROBE_RING = 16384;
  string admit_probe_text[ADMIT_PROBE_RING];
  longint admit_probe_cycle[ADMIT_PROBE_RING];

  function automatic string admit_probe(longint cycle);
    int at;
    if (cycle < 0) return "";
    at = int'(cycle % ADMIT_PROBE_RING);
    return admit_probe_cycle[at] == cycle ? admit_probe_text[at] : "";
  endfunction

  typedef class rks_tb_fe;
  typedef class rks_tb_lsu;
  typedef class rks_tb_fp;
  typedef class rks_tb_scoreboard;
  typedef class rks_tb_flow;
  typedef class rks_tb_watch;
  typedef class rks_tb_stats;
  typedef class rks_tb_older;
  typedef class rks_tb_cap;

  `include "rks_tb_base.svh"
  `include "rks_tb_fe.svh"
  `include "rks_tb_lsu.svh"
  `include "rks_tb_fp.svh"
  `include "rks_tb_apb.svh"
  `include "rks_tb_scoreboard.svh"
  `include "rks_tb_flow.svh"
  `include "rks_tb_watch.svh"
  `include "rks_tb_stats.svh"
  `include "rks_tb_older.svh"
  `include "rks_tb_cap.svh"
  `include "rks_tb_env.svh"
  `include "rks_tb_test.svh"
endpackage
