// Global configuration and per-queue reset handshake
interface wk_qctl_if;
  import wk_pkg::*;

  cfg_t cfg;
  logic [NumQueues-1:0] qreset_req;
  logic [NumQueues-1:0] qreset_done;
  logic idle;

  modport regs(output cfg, output qreset_req, input qreset_done, input idle);
  modport sched(input cfg, input qreset_req, output qreset_done, output idle);
endinterface
