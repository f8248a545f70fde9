// Directed test of the address generator and the memories with a behavioural SISO side
module tb_il
  import wk_pkg::*;
  import wk_il_default_pkg::*;
#(
    parameter int NumSiso = 8,
    parameter int Seed = 1
);
  localparam int PairWidth = $clog2(KMax / NumSiso / 2);
  localparam int WatchdogCycles = 2_000_000;
  localparam int NumCopies = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_il: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  wk_tbl_if tbl ();
  wk_llr_wr_if #(.NumSiso(NumSiso)) llr_wr ();
  wk_llr_rb_if #(.NumSiso(NumSiso)) llr_rb ();

  // No write-back read-out in this bench
  assign llr_rb.valid = 1'b0;
  assign llr_rb.buf_sel = 1'b0;
  assign llr_rb.stream = '0;
  assign llr_rb.pair = '0;
  assign llr_rb.odd = 1'b0;
  wk_siso_mem_if #(.NumSiso(NumSiso)) smem ();
  wk_mem_ctl_if #(.NumSiso(NumSiso)) mctl ();
  wk_route_if #(.NumSiso(NumSiso)) route ();

  wk_il_agen #(
      .NumSiso(NumSiso)
  ) u_il_agen (
      .clk  (clk),
      .rst_n(rst_n),
      .tbl  (tbl.agen),
      .mctl (mctl.agen),
      .smem (smem.monitor),
      .route(route.agen)
  );

  wk_llr_mem #(
      .NumSiso(NumSiso)
  ) u_llr_mem (
      .clk   (clk),
      .rst_n (rst_n),
      .llr_wr(llr_wr.mem),
      .llr_rb(llr_rb.mem),
      .smem  (smem.mem),
      .mctl  (mctl.mem),
      .route (route.mem)
  );

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  // Reference interleaver and entry checks from the model
  function automatic int ref_pi(int k, il_entry_t entry, int i);
    return wk_model_dpi_pkg::wk_dpi_pi(k, int'(entry.p), int'(entry.q[0]), int'(entry.q[1]),
                                       int'(entry.q[2]), int'(entry.q[3]), i);
  endfunction

  function automatic int ref_gcd(int a, int b);
    while (b != 0) begin
      int t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  // The table also refuses P or Q outside 0..K-1, which the model does not check
  function automatic logic [1:0] ref_flags(int index, il_entry_t entry);
    int k = 64 * (index + 1);
    int contention_free;
    int spread;
    int ok = wk_model_dpi_pkg::wk_dpi_tbl_check(
        k,
        int'(entry.p),
        int'(entry.q[0]),
        int'(entry.q[1]),
        int'(entry.q[2]),
        int'(entry.q[3]),
        contention_free,
        spread
    );
    bit in_range = (int'(entry.p) < k);
    for (int r = 0; r < 4; r++) begin
      if (int'(entry.q[r]) >= k) in_range = 0;
    end
    return {ok != 0 && in_range, contention_free != 0 && in_range};
  endfunction

  // Reference memory contents
  int chan[2][3][KMax];
  int tails[2][NumTail];
  int ext[NumCopies][KMax];
  int dec[NumCopies][KMax];

  // Half-iteration context seen by the SISO side
  int hi_k;
  int hi_len;
  bit hi_interleaved;
  bit hi_serialize;
  int hi_rd_copy;
  int hi_buf;
  bit hi_apr_zero;
  il_entry_t hi_entry;

  int rd_order[$];
  int rd_next;
  int wr_next;
  int rd_done;
  int wr_done;
  int rd_gap_pct = 0;
  int wr_gap_pct = 0;
  int data_checks;
  int stall_cycles;
  int conflict_pulses;

  // Plane reads
  int pl_queue[$];
  int pl_checks;

  function automatic int position(int pair, int lane, int step);
    int natural_pos = lane * hi_len + 2 * pair + step;
    return hi_interleaved ? ref_pi(hi_k, hi_entry, natural_pos) : natural_pos;
  endfunction

  function automatic bit step_collides(int pair);
    int pe;
    int po;
    if (!hi_interleaved) return 0;
    pe = ref_pi(hi_k, hi_entry, 2 * pair);
    po = ref_pi(hi_k, hi_entry, 2 * pair + 1);
    return (pe % 2) == (po % 2);
  endfunction

  // SISO side driver
  initial begin
    smem.rd_valid = 1'b0;
    smem.rd_pair  = '0;
    smem.wr_valid = 1'b0;
    smem.wr_pair  = '0;
    smem.wr_ext   = '0;
    smem.wr_dec   = '0;
    smem.wr_oth   = '0;
  end

  bit rd_accepted;
  bit wr_accepted;
  bit siso_run;

  always @(negedge clk) begin
    if (!siso_run) begin
      smem.rd_valid <= 1'b0;
      smem.wr_valid <= 1'b0;
    end else begin
      if (!smem.rd_valid || rd_accepted) begin
        if (rd_next < rd_order.size() && $urandom_range(99) >= rd_gap_pct) begin
          smem.rd_valid <= 1'b1;
          smem.rd_pair  <= PairWidth'(rd_order[rd_next]);
          rd_next++;
        end else begin
          smem.rd_valid <= 1'b0;
        end
      end
      if (!smem.wr_valid || wr_accepted) begin
        if (wr_next < hi_len / 2 && wr_next < rd_done && $urandom_range(99) >= wr_gap_pct) begin
          smem.wr_valid <= 1'b1;
          smem.wr_pair  <= PairWidth'(wr_next);
          for (int lane = 0; lane < NumSiso; lane++) begin
            for (int step = 0; step < 2; step++) begin
              smem.wr_ext[lane][step] <= ExtWidth'($urandom);
              smem.wr_dec[lane][step] <= 1'($urandom);
            end
          end
          wr_next++;
        end else begin
          smem.wr_valid <= 1'b0;
        end
      end
    end
  end

  // SISO side monitor, sampled before each edge
  typedef struct {
    bit valid;
    int pair;
  } pending_t;
  pending_t pending[4];
  bit expect_stall;
  bit expect_conflict;

  // Set while a forced lane rotation makes every step of that side fail the lane check
  bit misroute_rd;
  bit misroute_wr;

  always @(posedge clk) begin
    rd_accepted = 1'b0;
    wr_accepted = 1'b0;
    if (!rst_n) begin
      for (int i = 0; i < 4; i++) pending[i].valid = 0;
      expect_stall = 0;
      expect_conflict = 0;
    end else begin
      if (expect_stall && !route.stall) fail("split step without a stall cycle");
      if (mctl.conflict !== expect_conflict)
        fail($sformatf("conflict pulse %0b, expected %0b", mctl.conflict, expect_conflict));
      if (mctl.conflict) conflict_pulses++;
      expect_stall = 0;
      expect_conflict = 0;
      if (route.stall) begin
        stall_cycles++;
      end else begin
        // Read data of the transfer four non-stalled cycles back
        if (smem.rd_data_valid !== pending[3].valid) begin
          fail($sformatf("rd_data_valid %0b, expected %0b", smem.rd_data_valid, pending[3].valid));
        end else if (pending[3].valid) begin
          for (int lane = 0; lane < NumSiso; lane++) begin
            for (int step = 0; step < 2; step++) begin
              automatic int pos = position(pending[3].pair, lane, step);
              automatic int natural_pos = lane * hi_len + 2 * pending[3].pair + step;
              automatic int exp_sys = chan[hi_buf][0][pos];
              automatic int exp_par = chan[hi_buf][hi_interleaved?2 : 1][natural_pos];
              automatic int exp_apr = hi_apr_zero ? 0 : ext[hi_rd_copy][pos];
              automatic int exp_oth = dec[hi_rd_copy][pos];
              // Extrinsic left by a job of another size is not defined
              if (int'(smem.rd_sys[lane][step]) != exp_sys ||
                  int'(smem.rd_par[lane][step]) != exp_par ||
                  (exp_apr >= 0 && int'(smem.rd_apr[lane][step]) != exp_apr) ||
                  (exp_oth >= 0 && int'(smem.rd_oth[lane][step]) != exp_oth)) begin
                fail({
                     $sformatf(
                         "pair %0d lane %0d step %0d pos %0d: ", pending[3].pair, lane, step, pos
                     ),
                     $sformatf(
                         "sys %0d/%0d par %0d/%0d apr %0d/%0d oth %0d/%0d",
                         smem.rd_sys[lane][step],
                         exp_sys,
                         smem.rd_par[lane][step],
                         exp_par,
                         smem.rd_apr[lane][step],
                         exp_apr,
                         smem.rd_oth[lane][step],
                         exp_oth
                     )
                     });
              end
            end
          end
          data_checks++;
        end
        for (int i = 3; i > 0; i--) pending[i] = pending[i-1];
        pending[0].valid = smem.rd_valid;
        pending[0].pair  = int'(smem.rd_pair);

        if (smem.rd_valid) begin
          rd_accepted = 1'b1;
          rd_done++;
          if (misroute_rd || step_collides(int'(smem.rd_pair))) expect_conflict = 1;
          if (misroute_rd || hi_serialize || step_collides(int'(smem.rd_pair))) expect_stall = 1;
        end
        if (smem.wr_valid) begin
          wr_accepted = 1'b1;
          wr_done++;
          if (misroute_wr || step_collides(int'(smem.wr_pair))) expect_conflict = 1;
          if (misroute_wr || hi_serialize || step_collides(int'(smem.wr_pair))) expect_stall = 1;
          for (int lane = 0; lane < NumSiso; lane++) begin
            for (int step = 0; step < 2; step++) begin
              automatic int pos = position(int'(smem.wr_pair), lane, step);
              ext[1-hi_rd_copy][pos] = int'(smem.wr_ext[lane][step]);
              dec[1-hi_rd_copy][pos] = int'(smem.wr_dec[lane][step]);
            end
          end
        end
      end

      // Plane read results
      if (mctl.pl_data_valid) begin
        if (pl_queue.size() == 0) begin
          fail("plane data without a request");
        end else begin
          automatic int request = pl_queue.pop_front();
          automatic int copy = request / 65536;
          automatic int pair = request % 65536;
          for (int lane = 0; lane < NumSiso; lane++) begin
            for (int step = 0; step < 2; step++) begin
              automatic int expected = dec[copy][lane*hi_len+2*pair+step];
              if (expected >= 0 && int'(mctl.pl_data[lane][step]) != expected) begin
                fail($sformatf("plane copy %0d pair %0d lane %0d step %0d", copy, pair, lane, step
                     ));
              end
            end
          end
          pl_checks++;
        end
      end
    end
  end

  // Plane requests are checked exactly two cycles later
  int pl_age[$];
  always @(posedge clk) begin
    if (rst_n && mctl.pl_valid) pl_queue.push_back(int'(mctl.pl_copy) * 65536 + int'(mctl.pl_pair));
  end

  // Control side
  initial begin
    mctl.prepare = 1'b0;
    mctl.hi_start = 1'b0;
    mctl.buf_sel = 1'b0;
    mctl.interleaved = 1'b0;
    mctl.rd_copy = 1'b0;
    mctl.apr_zero = 1'b0;
    mctl.serialize = 1'b0;
    mctl.k = '0;
    mctl.seg_len = '0;
    mctl.entry = '0;
    mctl.pl_valid = 1'b0;
    mctl.pl_copy = 1'b0;
    mctl.pl_pair = '0;
    llr_wr.valid = 1'b0;
    llr_wr.buf_sel = 1'b0;
    llr_wr.stream = '0;
    llr_wr.pair = '0;
    llr_wr.odd = 1'b0;
    llr_wr.data = '0;
    llr_wr.tail_valid = 1'b0;
    llr_wr.tail_index = '0;
    llr_wr.tail_data = '0;
    tbl.commit_valid = 1'b0;
    tbl.commit_index = '0;
    tbl.commit_entry = '0;
    tbl.rb_index = '0;
    tbl.lk_valid = 1'b0;
    tbl.lk_index = '0;
  end

  task automatic load_buffer(int buffer, int k);
    int len = k / NumSiso;
    for (int stream = 0; stream < 3; stream++) begin
      for (int pair = 0; pair < len / 2; pair++) begin
        for (int odd = 0; odd < 2; odd++) begin
          @(negedge clk);
          llr_wr.valid = 1'b1;
          llr_wr.buf_sel = 1'(buffer);
          llr_wr.stream = 2'(stream);
          llr_wr.pair = PairWidth'(pair);
          llr_wr.odd = 1'(odd);
          for (int lane = 0; lane < NumSiso; lane++) begin
            int value = $urandom_range(63);
            llr_wr.data[lane] = LlrWidth'(value);
            chan[buffer][stream][lane*len+2*pair+odd] = value;
          end
        end
      end
    end
    for (int index = 0; index < NumTail; index++) begin
      @(negedge clk);
      llr_wr.valid = 1'b0;
      llr_wr.tail_valid = 1'b1;
      llr_wr.buf_sel = 1'(buffer);
      llr_wr.tail_index = 4'(index);
      tails[buffer][index] = $urandom_range(63);
      llr_wr.tail_data = LlrWidth'(tails[buffer][index]);
    end
    @(negedge clk);
    llr_wr.valid = 1'b0;
    llr_wr.tail_valid = 1'b0;
  endtask

  function automatic void build_read_order(int half_len);
    rd_order.delete();
    for (int low = 0; low < half_len; low += SubWindowPairs) begin
      int high = (low + SubWindowPairs < half_len) ? low + SubWindowPairs - 1 : half_len - 1;
      for (int pair = high; pair >= low; pair--) rd_order.push_back(pair);
    end
  endfunction

  // A lead of zero starts with hi_start alone, otherwise prepare comes that many cycles earlier
  task automatic half_iteration(int k, il_entry_t entry, int buffer, bit interleaved, int rd_copy,
                                bit apr_zero, bit serialize, int lead);
    longint start_cycle;
    int steps;
    int pulses_before = conflict_pulses;
    hi_k = k;
    hi_len = k / NumSiso;
    hi_interleaved = interleaved;
    hi_serialize = serialize && interleaved;
    hi_rd_copy = rd_copy;
    hi_buf = buffer;
    hi_apr_zero = apr_zero;
    hi_entry = entry;
    build_read_order(hi_len / 2);
    rd_next = 0;
    wr_next = 0;
    rd_done = 0;
    wr_done = 0;
    stall_cycles = 0;
    @(negedge clk);
    mctl.prepare = (lead > 0);
    mctl.hi_start = (lead == 0);
    mctl.buf_sel = 1'(buffer);
    mctl.interleaved = interleaved;
    mctl.rd_copy = 1'(rd_copy);
    mctl.apr_zero = apr_zero;
    mctl.serialize = serialize;
    mctl.k = KWidth'(k);
    mctl.seg_len = SegLenWidth'(hi_len);
    mctl.entry = entry;
    if (lead > 0) begin
      @(negedge clk);
      mctl.prepare = 1'b0;
      repeat (lead - 1) @(negedge clk);
      mctl.hi_start = 1'b1;
    end
    @(negedge clk);
    mctl.hi_start = 1'b0;
    start_cycle = cycle;
    siso_run = 1'b1;
    wait (rd_done == hi_len / 2 && wr_done == hi_len / 2);
    repeat (8) @(negedge clk);
    siso_run = 1'b0;
    steps = hi_len / 2;
    $display("  K=%0d %s%s copy %0d lead %0d: %0d steps in %0d cycles, %0d stall cycles", k,
             interleaved ? "interleaved" : "natural", hi_serialize ? " serialized" : "", rd_copy,
             lead, steps, cycle - start_cycle - 8, stall_cycles);
    // Routes prepared three cycles ahead are ready for a read in the cycle after hi_start
    if (lead >= 3 && !hi_serialize && conflict_pulses == pulses_before && stall_cycles != 0) begin
      fail($sformatf("prepared half-iteration without collisions stalled %0d cycles", stall_cycles
           ));
    end
  endtask

  task automatic check_planes(int k);
    hi_len = k / NumSiso;
    for (int copy = 0; copy < NumCopies; copy++) begin
      for (int pair = 0; pair < hi_len / 2; pair++) begin
        @(negedge clk);
        mctl.pl_valid = 1'b1;
        mctl.pl_copy  = 1'(copy);
        mctl.pl_pair  = PairWidth'(pair);
      end
    end
    @(negedge clk);
    mctl.pl_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (pl_queue.size() != 0) fail("plane reads left without data");
  endtask

  task automatic check_tails(int buffer);
    @(negedge clk);
    mctl.buf_sel = 1'(buffer);
    @(negedge clk);
    for (int index = 0; index < NumTail; index++) begin
      if (int'(smem.tail_llr[index]) != tails[buffer][index]) fail($sformatf("tail %0d", index));
    end
  endtask

  // One job: load, three half-iterations with every copy both read and written, planes
  task automatic run_job(int k, il_entry_t entry, int buffer, bit serialize);
    int pulses_at_start = conflict_pulses;
    logic [1:0] flags = ref_flags(k / 64 - 1, entry);
    if (!flags[1]) fail($sformatf("test entry for K=%0d is not a bijection", k));
    if (serialize && flags[0]) fail($sformatf("test entry for K=%0d is contention-free", k));
    $display("Job K=%0d P=%0d Q=(%0d,%0d,%0d,%0d) cf %0b buffer %0d", k, entry.p, entry.q[0],
             entry.q[1], entry.q[2], entry.q[3], flags[0], buffer);
    for (int copy = 0; copy < NumCopies; copy++) begin
      for (int pos = 0; pos < KMax; pos++) begin
        ext[copy][pos] = -1;
        dec[copy][pos] = -1;
      end
    end
    load_buffer(buffer, k);
    check_tails(buffer);
    half_iteration(k, entry, buffer, 1'b0, 0, 1'b1, serialize, 4);
    half_iteration(k, entry, buffer, 1'b1, 1, 1'b0, serialize, $urandom_range(4));
    check_planes(k);
    half_iteration(k, entry, buffer, 1'b0, 0, 1'b0, serialize, 0);
    check_planes(k);
    half_iteration(k, entry, buffer, 1'b1, 1, 1'b0, serialize, 3);
    check_planes(k);
    $display("  conflict pulses %0d", conflict_pulses - pulses_at_start);
  endtask

  // Lane check of the conflict detector. Forcing the lane rotation of one walk to zero makes
  // its reference segment differ from the route on every step, while the routes stay right:
  // each step of that side must pulse conflict and split, and the data checks still hold.
  task automatic misroute_job(int k, il_entry_t entry, int buffer);
    int pulses_before;
    int steps = k / NumSiso / 2;
    $display("Lane check K=%0d P=%0d with forced lane rotations", k, entry.p);
    for (int copy = 0; copy < NumCopies; copy++) begin
      for (int pos = 0; pos < KMax; pos++) begin
        ext[copy][pos] = -1;
        dec[copy][pos] = -1;
      end
    end
    load_buffer(buffer, k);
    half_iteration(k, entry, buffer, 1'b0, 0, 1'b1, 1'b0, 4);

    force u_il_agen.u_rd_walk.lane_rotation = '0;
    misroute_rd   = 1'b1;
    pulses_before = conflict_pulses;
    half_iteration(k, entry, buffer, 1'b1, 1, 1'b0, 1'b0, 4);
    release u_il_agen.u_rd_walk.lane_rotation;
    misroute_rd = 1'b0;
    if (conflict_pulses - pulses_before != steps) begin
      fail($sformatf(
           "forced read misroute gave %0d conflict pulses for %0d steps",
           conflict_pulses - pulses_before,
           steps
           ));
    end

    force u_il_agen.u_wr_walk.lane_rotation = '0;
    misroute_wr   = 1'b1;
    pulses_before = conflict_pulses;
    half_iteration(k, entry, buffer, 1'b0, 0, 1'b0, 1'b0, 4);
    release u_il_agen.u_wr_walk.lane_rotation;
    misroute_wr = 1'b0;
    if (conflict_pulses - pulses_before != steps) begin
      fail($sformatf(
           "forced write misroute gave %0d conflict pulses for %0d steps",
           conflict_pulses - pulses_before,
           steps
           ));
    end

    // Routes are reloaded at the next start, so the check passes again
    pulses_before = conflict_pulses;
    half_iteration(k, entry, buffer, 1'b1, 1, 1'b0, 1'b0, 4);
    if (conflict_pulses != pulses_before) fail("conflict pulses after the forced rotations");
    check_planes(k);
  endtask

  // Table checks
  task automatic table_tests();
    il_entry_t entry;
    logic [1:0] flags;
    // Defaults after reset
    for (int index = 0; index < TableEntries; index++) begin
      @(negedge clk);
      tbl.rb_index = TableIndexWidth'(index);
      tbl.lk_valid = 1'b1;
      tbl.lk_index = TableIndexWidth'(index);
      @(negedge clk);
      tbl.lk_valid = 1'b0;
      flags = ref_flags(index, DefaultTable[index]);
      if (!tbl.lk_done) fail("lk_done missing");
      if (tbl.rb_entry !== DefaultTable[index] || {tbl.rb_ok, tbl.rb_cf} !== flags)
        fail($sformatf("default read-back %0d", index));
      if (tbl.lk_entry !== DefaultTable[index] || {tbl.lk_ok, tbl.lk_cf} !== flags)
        fail($sformatf("default lookup %0d", index));
    end
    // Commits of valid, not contention-free and invalid entries
    for (int trial = 0; trial < 300; trial++) begin
      int index = $urandom_range(TableEntries - 1);
      int k = 64 * (index + 1);
      int kind = trial % 6;
      il_entry_t old_entry;
      logic [1:0] old_flags;
      bit saw_busy_low;
      entry.p = IlWidth'($urandom_range(k - 1));
      for (int r = 0; r < 4; r++) entry.q[r] = IlWidth'($urandom_range(k - 1));
      case (kind)
        0: entry.p = IlWidth'(1);
        1: entry.p[0] = 1'b1;
        2: entry.p = IlWidth'(k + $urandom_range(8));
        3: entry.q[1] = IlWidth'(k + $urandom_range(8));
        default: ;
      endcase
      if (trial == 0)
        entry = '{p: IlWidth'(1), q: '{IlWidth'(0), IlWidth'(3), IlWidth'(1), IlWidth'(0)}};
      // Old contents through read-back
      @(negedge clk);
      tbl.rb_index = TableIndexWidth'(index);
      @(negedge clk);
      old_entry = tbl.rb_entry;
      old_flags = {tbl.rb_ok, tbl.rb_cf};
      tbl.commit_valid = 1'b1;
      tbl.commit_index = TableIndexWidth'(index);
      tbl.commit_entry = entry;
      @(negedge clk);
      tbl.commit_valid = 1'b0;
      // Lookups every cycle while the commit runs: busy means the old entry
      saw_busy_low = 0;
      while (!saw_busy_low) begin
        bit busy_now;
        busy_now = tbl.commit_busy;
        tbl.lk_valid = 1'b1;
        tbl.lk_index = TableIndexWidth'(index);
        @(negedge clk);
        tbl.lk_valid = 1'b0;
        if (busy_now) begin
          if (tbl.lk_entry !== old_entry || {tbl.lk_ok, tbl.lk_cf} !== old_flags)
            fail("lookup during commit did not return the old entry");
        end else begin
          saw_busy_low = 1;
        end
      end
      flags = ref_flags(index, entry);
      if (tbl.lk_entry !== entry || {tbl.lk_ok, tbl.lk_cf} !== flags)
        fail($sformatf(
             "lookup after commit, index %0d P %0d: flags %b expected %b",
             index,
             entry.p,
             {
               tbl.lk_ok, tbl.lk_cf
             },
             flags
             ));
      @(negedge clk);
      if (tbl.rb_entry !== entry || {tbl.rb_ok, tbl.rb_cf} !== flags)
        fail($sformatf("read-back after commit, index %0d", index));
    end
    $display("Table: defaults and 300 commits checked");
  endtask

  // Entries for the decode tests
  function automatic il_entry_t make_entry(int k, int p, int q0, int q1, int q2, int q3);
    il_entry_t entry;
    entry.p = IlWidth'(p);
    entry.q = '{IlWidth'(q3 % k), IlWidth'(q2 % k), IlWidth'(q1 % k), IlWidth'(q0 % k)};
    return entry;
  endfunction

  function automatic int coprime_p(int k, int start);
    int p = start | 1;
    while (ref_gcd(p, k) != 1) p += 2;
    return p % k;
  endfunction

  initial begin
    int seed = Seed;
    void'($urandom(seed));
    siso_run = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    table_tests();

    // Contention-free entries, one with all Q odd
    run_job(256, make_entry(256, 45, 0, 8, 4, 12), 0, 1'b0);
    run_job(320, DefaultTable[4], 1, 1'b0);
    run_job(1088, make_entry(1088, coprime_p(1088, 411), 1, 5, 77, 301), 0, 1'b0);
    rd_gap_pct = 30;
    wr_gap_pct = 40;
    run_job(6144, make_entry(6144, 1201, 0, 2, 8, 602), 1, 1'b0);
    rd_gap_pct = 0;
    wr_gap_pct = 0;
    run_job(8192, make_entry(8192, coprime_p(8192, 3131), 3, 7, 11, 4095), 0, 1'b0);

    // Not contention-free: detector alone, then serialized
    run_job(512, make_entry(512, 197, 0, 1, 3, 0), 1, 1'b0);
    run_job(8192, make_entry(8192, 1, 0, 1, 3, 0), 0, 1'b1);
    rd_gap_pct = 20;
    wr_gap_pct = 20;
    run_job(2048, make_entry(2048, 301, 2, 7, 5, 10), 1, 1'b1);

    misroute_job(256, make_entry(256, 45, 0, 8, 4, 12), 0);
    misroute_job(1088, make_entry(1088, coprime_p(1088, 411), 1, 5, 77, 301), 1);

    // Default table entries of several sizes
    for (int index = 3; index < TableEntries; index += 31) begin
      run_job(64 * (index + 1), DefaultTable[index], index % 2, 1'b0);
    end

    $display("%0d read steps checked, %0d plane reads checked", data_checks, pl_checks);
    if (errors == 0 && data_checks > 0) begin
      $display("PASS tb_il NumSiso=%0d", NumSiso);
      $finish;
    end else begin
      $display("FAIL tb_il NumSiso=%0d: %0d errors", NumSiso, errors);
      $fatal(1);
    end
  end
endmodule
