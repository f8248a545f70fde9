// Interleaver table with staged commit, read-back and lookup, in two banks: the binary bank
// and the double-binary bank, each of TableEntries entries. The bank is the top address bit.
// Written entries live in two RAM copies (one per read port) and a flag per entry picks
// them over the default table, so a reset needs no fill sequence. A commit checks the
// entry over a few cycles (shift-subtract gcd) before it writes both copies. An entry of
// the double-binary bank is checked over N = K/2 couples, and its CF bit equals its OK bit.
module wk_il_table
  import wk_pkg::*;
  import wk_il_default_pkg::*;
(
    input logic clk,
    input logic rst_n,
    wk_tbl_if.agen tbl
);
  localparam int EntryWidth = $bits(il_entry_t);
  localparam int RecordWidth = EntryWidth + 2;
  localparam int KShift = $clog2(KStep);
  localparam int NumBanks = 2;
  localparam int Records = NumBanks * TableEntries;
  localparam int RecordAddrWidth = TableIndexWidth + 1;

  typedef struct packed {
    il_entry_t entry;
    logic ok;
    logic cf;
  } record_t;

  // Elaboration-time checks of the default table
  function automatic int gcd_const(int a, int b);
    int x = a;
    int y = b;
    while (y != 0) begin
      int t = x % y;
      x = y;
      y = t;
    end
    return x;
  endfunction

  // Bank 0 is the binary bank over K, bank 1 the double-binary bank over N = K/2 couples
  function automatic record_t default_record(int bank, int index);
    record_t record;
    il_entry_t entry = (bank == 0) ? DefaultTable[index] : DbDefaultTable[index];
    int k = (bank == 0) ? KStep * (index + 1) : KStep * (index + 1) / 2;
    int p = int'(entry.p);
    logic [3:0] classes = '0;
    record.entry = entry;
    record.ok = (p >= 1) && (p < k) && (gcd_const(p, k) == 1);
    for (int r = 0; r < 4; r++) begin
      int q = int'(entry.q[r]);
      if (q >= k) begin
        record.ok = 1'b0;
      end
      classes[(p*r+q)%4] = 1'b1;
    end
    if (classes != 4'hF) begin
      record.ok = 1'b0;
    end
    record.cf = record.ok && ((bank != 0) ||
        ((entry.q[0][0] == entry.q[1][0]) && (entry.q[2][0] == entry.q[3][0])));
    return record;
  endfunction

  function automatic record_t [Records-1:0] default_records();
    record_t [Records-1:0] records;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int index = 0; index < TableEntries; index++) begin
        records[bank*TableEntries+index] = default_record(bank, index);
      end
    end
    return records;
  endfunction

  localparam record_t [Records-1:0] DefaultRecords = default_records();

  // Entries written since reset, per bank
  logic [Records-1:0] written;

  // Commit validation
  typedef enum logic [1:0] {
    CommitIdle,
    CommitCheck,
    CommitWrite
  } commit_state_e;

  commit_state_e commit_state;
  logic [RecordAddrWidth-1:0] commit_addr;
  logic commit_db;
  il_entry_t commit_entry;
  logic commit_range_ok;
  logic commit_map_ok;
  logic commit_coprime;
  logic [KWidth-1:0] gcd_a;
  logic [KWidth-1:0] gcd_b;
  logic [KWidth-1:0] new_k;
  logic new_range_ok;
  logic new_map_ok;
  logic [3:0][1:0] new_class;
  record_t commit_record;
  logic commit_write;

  // K of the entry, or N = K/2 for the double-binary bank
  assign new_k = (KWidth'(tbl.commit_index) + 1'b1) << (tbl.commit_bank ? KShift - 1 : KShift);

  always_comb begin
    new_range_ok = (tbl.commit_entry.p != '0) && (KWidth'(tbl.commit_entry.p) < new_k);
    for (int r = 0; r < 4; r++) begin
      if (KWidth'(tbl.commit_entry.q[r]) >= new_k) begin
        new_range_ok = 1'b0;
      end
      new_class[r] = tbl.commit_entry.p[1:0] * r[1:0] + tbl.commit_entry.q[r][1:0];
    end
    new_map_ok = 1'b1;
    for (int r = 0; r < 4; r++) begin
      for (int s = r + 1; s < 4; s++) begin
        if (new_class[r] == new_class[s]) begin
          new_map_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_state <= CommitIdle;
    end else begin
      case (commit_state)
        CommitIdle: begin
          if (tbl.commit_valid) begin
            commit_state <= CommitCheck;
          end
        end
        CommitCheck: begin
          if (gcd_a == gcd_b || gcd_a == '0 || gcd_b == '0 || (!gcd_a[0] && !gcd_b[0])) begin
            commit_state <= CommitWrite;
          end
        end
        CommitWrite: begin
          commit_state <= CommitIdle;
        end
        default: begin
          commit_state <= CommitIdle;
        end
      endcase
    end
  end

  // Binary gcd, stops early once both values are even
  always_ff @(posedge clk) begin
    if (commit_state == CommitIdle && tbl.commit_valid) begin
      commit_addr <= {tbl.commit_bank, tbl.commit_index};
      commit_db <= tbl.commit_bank;
      commit_entry <= tbl.commit_entry;
      commit_range_ok <= new_range_ok;
      commit_map_ok <= new_map_ok;
      gcd_a <= KWidth'(tbl.commit_entry.p);
      gcd_b <= new_k;
    end else if (commit_state == CommitCheck) begin
      if (gcd_a == gcd_b) begin
        commit_coprime <= (gcd_a == KWidth'(1'b1));
      end else if (gcd_a == '0 || gcd_b == '0) begin
        commit_coprime <= ((gcd_a | gcd_b) == KWidth'(1'b1));
      end else if (!gcd_a[0] && !gcd_b[0]) begin
        commit_coprime <= 1'b0;
      end else if (!gcd_a[0]) begin
        gcd_a <= gcd_a >> 1;
      end else if (!gcd_b[0]) begin
        gcd_b <= gcd_b >> 1;
      end else if (gcd_a > gcd_b) begin
        gcd_a <= gcd_a - gcd_b;
      end else begin
        gcd_b <= gcd_b - gcd_a;
      end
    end
  end

  assign commit_write = (commit_state == CommitWrite);
  assign commit_record.entry = commit_entry;
  assign commit_record.ok = commit_range_ok && commit_map_ok && commit_coprime;
  assign commit_record.cf = commit_record.ok && (commit_db ||
      ((commit_entry.q[0][0] == commit_entry.q[1][0]) &&
      (commit_entry.q[2][0] == commit_entry.q[3][0])));
  assign tbl.commit_busy = (commit_state != CommitIdle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (commit_write) begin
      written[commit_addr] <= 1'b1;
    end
  end

  // Read-back port
  logic [RecordAddrWidth-1:0] rb_addr;
  record_t rb_ram;
  record_t rb_default;
  logic rb_written;

  assign rb_addr = {tbl.rb_bank, tbl.rb_index};

  wk_ram_1r1w #(
      .Width(RecordWidth),
      .Depth(Records)
  ) u_rb_ram (
      .clk  (clk),
      .we   (commit_write),
      .waddr(commit_addr),
      .wdata(commit_record),
      .re   (1'b1),
      .raddr(rb_addr),
      .rdata(rb_ram)
  );

  always_ff @(posedge clk) begin
    rb_default <= DefaultRecords[rb_addr];
    rb_written <= written[rb_addr];
  end

  assign tbl.rb_entry = rb_written ? rb_ram.entry : rb_default.entry;
  assign tbl.rb_ok = rb_written ? rb_ram.ok : rb_default.ok;
  assign tbl.rb_cf = rb_written ? rb_ram.cf : rb_default.cf;

  // Lookup port
  logic [RecordAddrWidth-1:0] lk_addr;
  record_t lk_ram;
  record_t lk_default;
  logic lk_written;
  logic lk_done;

  assign lk_addr = {tbl.lk_bank, tbl.lk_index};

  wk_ram_1r1w #(
      .Width(RecordWidth),
      .Depth(Records)
  ) u_lk_ram (
      .clk  (clk),
      .we   (commit_write),
      .waddr(commit_addr),
      .wdata(commit_record),
      .re   (tbl.lk_valid),
      .raddr(lk_addr),
      .rdata(lk_ram)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lk_done <= 1'b0;
    end else begin
      lk_done <= tbl.lk_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl.lk_valid) begin
      lk_default <= DefaultRecords[lk_addr];
      lk_written <= written[lk_addr];
    end
  end

  assign tbl.lk_done = lk_done;
  assign tbl.lk_entry = lk_written ? lk_ram.entry : lk_default.entry;
  assign tbl.lk_ok = lk_written ? lk_ram.ok : lk_default.ok;
  assign tbl.lk_cf = lk_written ? lk_ram.cf : lk_default.cf;
endmodule
