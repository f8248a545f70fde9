// Scheduler to completion slots: one finished job's record
interface wk_cpl_if;
  import wk_pkg::*;

  logic valid;
  logic ready;
  logic [QueueWidth-1:0] qid;
  logic [RingIndexWidth-1:0] index;
  cpl_t record;

  modport sched(output valid, input ready, output qid, output index, output record);
  modport regs(input valid, output ready, input qid, input index, input record);
endinterface
