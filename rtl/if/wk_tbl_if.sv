// Interleaver table: commit and read-back from the registers, lookup from the scheduler
interface wk_tbl_if;
  import wk_pkg::*;

  logic commit_valid;
  logic commit_bank;
  logic [TableIndexWidth-1:0] commit_index;
  il_entry_t commit_entry;
  logic commit_busy;

  logic [TableIndexWidth-1:0] rb_index;
  logic rb_bank;
  il_entry_t rb_entry;
  logic rb_ok;
  logic rb_cf;

  logic lk_valid;
  logic lk_bank;
  logic [TableIndexWidth-1:0] lk_index;
  logic lk_done;
  il_entry_t lk_entry;
  logic lk_ok;
  logic lk_cf;

  modport regs(
      output rb_bank,
      output commit_bank,
      output commit_valid,
      output commit_index,
      output commit_entry,
      input commit_busy,
      output rb_index,
      input rb_entry,
      input rb_ok,
      input rb_cf
  );

  modport sched(
      output lk_bank,
      output lk_valid,
      output lk_index,
      input lk_done,
      input lk_entry,
      input lk_ok,
      input lk_cf
  );

  modport agen(
      input lk_bank,
      input rb_bank,
      input commit_bank,
      input commit_valid,
      input commit_index,
      input commit_entry,
      output commit_busy,
      input rb_index,
      output rb_entry,
      output rb_ok,
      output rb_cf,
      input lk_valid,
      input lk_index,
      output lk_done,
      output lk_entry,
      output lk_ok,
      output lk_cf
  );
endinterface
