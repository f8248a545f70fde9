// Iteration control internals shared by its modules
package wk_iter_pkg;
  import wk_pkg::*;

  localparam int CrcWidth = 24;

  // Extrinsic copy select on wk_mem_ctl_if
  localparam logic CopyA = 1'b0;
  localparam logic CopyB = 1'b1;

  // Decoded job handed from the output pass to the drain
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic [AddrWidth-1:0] out_addr;
    logic [KWidth-1:0] k;
    logic [HalfIterWidth-1:0] half_iters;
    logic conflict;
    logic [CrcWidth-1:0] crc_rem;
  } out_job_t;
endpackage
