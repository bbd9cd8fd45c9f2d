// Rakvere-SMT testbench port groups

`include "rks_defines.svh"

// Every model samples the outputs of a cycle and drives the inputs of the
// next one at the falling edge, so the block sees stable inputs at its edge.

interface rks_tb_sys_if (
    input logic clk
);
  logic rst_n;

  // Falling edge of every model step; reset is driven directly
  clocking cb @(negedge clk);
  endclocking
endinterface

interface rks_tb_fe_if (
    input logic clk
);
  import rks_pkg::*;

  logic      [RENAME_WIDTH-1:0]               dec_valid;
  dec_uop_t  [RENAME_WIDTH-1:0]               dec_uop;
  logic      [ NUM_THREADS-1:0][RB_CNT_W-1:0] dec_credit;
  redirect_t [ NUM_THREADS-1:0]               redirect;

  clocking cb @(negedge clk);
    input dec_credit, redirect;
    output dec_valid, dec_uop;
  endclocking
endinterface

interface rks_tb_lsu_if (
    input logic clk
);
  import rks_pkg::*;

  lsu_squash_t                        lsu_squash;
  logic                               ld_valid;
  load_req_t                          ld_req;
  logic                               ld_rsp_valid;
  load_rsp_t                          ld_rsp;
  logic                               ld_fill_pending;
  logic                               ld_viol_valid;
  load_viol_t                         ld_viol;
  logic                               st_valid;
  store_req_t                         st_req;
  logic                               st_rsp_valid;
  store_rsp_t                         st_rsp;
  logic        [NUM_THREADS-1:0][2:0] st_release;
  logic        [NUM_THREADS-1:0]      st_release_ready;
  logic        [NUM_THREADS-1:0]      st_drain;
  logic        [NUM_THREADS-1:0][2:0] irq;

  clocking cb @(negedge clk);
    input lsu_squash, ld_valid, ld_req, st_valid, st_req, st_release;
    output ld_rsp_valid, ld_rsp, ld_fill_pending, ld_viol_valid, ld_viol;
    output st_rsp_valid, st_rsp, st_release_ready, st_drain, irq;
  endclocking
endinterface

interface rks_tb_fp_if (
    input logic clk
);
  import rks_pkg::*;

  logic    [1:0] fp_valid;
  fp_req_t [1:0] fp_req;
  logic    [1:0] fp_rsp_valid;
  fp_rsp_t [1:0] fp_rsp;

  clocking cb @(negedge clk);
    input fp_valid, fp_req;
    output fp_rsp_valid, fp_rsp;
  endclocking
endinterface

interface rks_tb_apb_if (
    input logic clk
);
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking cb @(negedge clk);
    input prdata, pready, pslverr;
    output paddr, psel, penable, pwrite, pwdata, pstrb;
  endclocking
endinterface

interface rks_tb_trace_if (
    input logic clk
);
  import rks_pkg::*;

  logic          [COMMIT_WIDTH-1:0] cmt_valid;
  commit_trace_t [COMMIT_WIDTH-1:0] cmt;
  wb_t           [NUM_WB_TRACE-1:0] wb_trace;
  rn1_sum_t                         rename_trace;

  clocking cb @(negedge clk);
    input cmt_valid, cmt, wb_trace, rename_trace;
  endclocking
endinterface
