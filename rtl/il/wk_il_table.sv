// Interleaver table with staged commit, read-back and lookup.
// Written entries live in two RAM copies (one per read port) and a flag per entry picks
// them over the default table, so a reset needs no fill sequence. A commit checks the
// entry over a few cycles (shift-subtract gcd) before it writes both copies.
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

  function automatic record_t default_record(int index);
    record_t record;
    int k = KStep * (index + 1);
    int p = int'(DefaultTable[index].p);
    logic [3:0] classes = '0;
    record.entry = DefaultTable[index];
    record.ok = (p >= 1) && (p < k) && (gcd_const(p, k) == 1);
    for (int r = 0; r < 4; r++) begin
      int q = int'(DefaultTable[index].q[r]);
      if (q >= k) begin
        record.ok = 1'b0;
      end
      classes[(p*r+q)%4] = 1'b1;
    end
    if (classes != 4'hF) begin
      record.ok = 1'b0;
    end
    record.cf = record.ok &&
        (DefaultTable[index].q[0][0] == DefaultTable[index].q[1][0]) &&
        (DefaultTable[index].q[2][0] == DefaultTable[index].q[3][0]);
    return record;
  endfunction

  function automatic record_t [TableEntries-1:0] default_records();
    record_t [TableEntries-1:0] records;
    for (int index = 0; index < TableEntries; index++) begin
      records[index] = default_record(index);
    end
    return records;
  endfunction

  localparam record_t [TableEntries-1:0] DefaultRecords = default_records();

  // Entries written since reset
  logic [TableEntries-1:0] written;

  // Commit validation
  typedef enum logic [1:0] {
    CommitIdle,
    CommitCheck,
    CommitWrite
  } commit_state_e;

  commit_state_e commit_state;
  logic [TableIndexWidth-1:0] commit_index;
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

  assign new_k = (KWidth'(tbl.commit_index) + 1'b1) << KShift;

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
      commit_index <= tbl.commit_index;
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
  assign commit_record.cf = commit_record.ok &&
      (commit_entry.q[0][0] == commit_entry.q[1][0]) &&
      (commit_entry.q[2][0] == commit_entry.q[3][0]);
  assign tbl.commit_busy = (commit_state != CommitIdle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (commit_write) begin
      written[commit_index] <= 1'b1;
    end
  end

  // Read-back port
  record_t rb_ram;
  record_t rb_default;
  logic rb_written;

  wk_ram_1r1w #(
      .Width(RecordWidth),
      .Depth(TableEntries)
  ) u_rb_ram (
      .clk  (clk),
      .we   (commit_write),
      .waddr(commit_index),
      .wdata(commit_record),
      .re   (1'b1),
      .raddr(tbl.rb_index),
      .rdata(rb_ram)
  );

  always_ff @(posedge clk) begin
    rb_default <= DefaultRecords[tbl.rb_index];
    rb_written <= written[tbl.rb_index];
  end

  assign tbl.rb_entry = rb_written ? rb_ram.entry : rb_default.entry;
  assign tbl.rb_ok = rb_written ? rb_ram.ok : rb_default.ok;
  assign tbl.rb_cf = rb_written ? rb_ram.cf : rb_default.cf;

  // Lookup port
  record_t lk_ram;
  record_t lk_default;
  logic lk_written;
  logic lk_done;

  wk_ram_1r1w #(
      .Width(RecordWidth),
      .Depth(TableEntries)
  ) u_lk_ram (
      .clk  (clk),
      .we   (commit_write),
      .waddr(commit_index),
      .wdata(commit_record),
      .re   (tbl.lk_valid),
      .raddr(tbl.lk_index),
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
      lk_default <= DefaultRecords[tbl.lk_index];
      lk_written <= written[tbl.lk_index];
    end
  end

  assign tbl.lk_done = lk_done;
  assign tbl.lk_entry = lk_written ? lk_ram.entry : lk_default.entry;
  assign tbl.lk_ok = lk_written ? lk_ram.ok : lk_default.ok;
  assign tbl.lk_cf = lk_written ? lk_ram.cf : lk_default.cf;
endmodule
