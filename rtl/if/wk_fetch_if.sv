// Queue arbiter to scheduler: the next descriptor to fetch
interface wk_fetch_if;
  import wk_pkg::*;

  logic valid;
  logic ready;
  logic [QueueWidth-1:0] qid;
  logic [AddrWidth-1:0] addr;
  logic [RingIndexWidth-1:0] index;
  logic done;
  logic [QueueWidth-1:0] done_qid;

  modport regs(
      output valid,
      input ready,
      output qid,
      output addr,
      output index,
      input done,
      input done_qid
  );
  modport sched(
      input valid,
      output ready,
      input qid,
      input addr,
      input index,
      output done,
      output done_qid
  );
endinterface
