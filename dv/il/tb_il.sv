// Directed test of the address generator and the memories with a behavioural SISO side,
// for the binary code and the double-binary code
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

  // Double-binary reference, computed here independently of the model: the couple
  // interleaver over N = K/2 couples and the checks of an entry of the double-binary bank
  function automatic int ref_db_pi(int n, il_entry_t entry, int j);
    longint value = longint'(entry.p) * longint'(j) + longint'(entry.q[j%4]);
    return int'(value % longint'(n));
  endfunction

  // The model's couple interleaver, which the walk checks use, agrees with ours at every couple
  function automatic void check_model_db_pi(int k, il_entry_t entry);
    for (int j = 0; j < k / 2; j++) begin
      int model = wk_model_dpi_pkg::wk_dpi_db_pi(k, int'(entry.p), int'(entry.q[0]),
                                                 int'(entry.q[1]), int'(entry.q[2]),
                                                 int'(entry.q[3]), j);
      if (model != ref_db_pi(k / 2, entry, j)) begin
        errors++;
        $display("ERROR: model couple interleaver at K=%0d j=%0d gives %0d, ours %0d", k, j,
                 model, ref_db_pi(k / 2, entry, j));
        return;
      end
    end
  endfunction

  // {ok, cf} of an entry of the double-binary bank at index: P in 1..N-1, every Q in 0..N-1,
  // gcd(P, N) = 1 and r -> (P*r + Q[r]) mod 4 a permutation; CF equals OK. The model's check
  // must agree.
  function automatic logic [1:0] ref_db_flags(int index, il_entry_t entry);
    int n = 32 * (index + 1);
    int p = int'(entry.p);
    bit ok = (p >= 1) && (p < n) && (ref_gcd(p, n) == 1);
    bit [3:0] classes = '0;
    int spread;
    int model;
    for (int r = 0; r < 4; r++) begin
      if (int'(entry.q[r]) >= n) ok = 0;
      classes[(p*r+int'(entry.q[r]))%4] = 1'b1;
    end
    if (classes != 4'hF) ok = 0;
    model = wk_model_dpi_pkg::wk_dpi_db_tbl_check(2 * n, p, int'(entry.q[0]), int'(entry.q[1]),
                                                  int'(entry.q[2]), int'(entry.q[3]), spread);
    if ((model != 0) != ok) begin
      errors++;
      $display("ERROR: model check of double-binary entry %0d P=%0d gives %0d, ours %0b", index,
               p, model, ok);
    end
    return {ok, ok};
  endfunction

  function automatic logic [1:0] ref_bank_flags(int bank, int index, il_entry_t entry);
    return (bank == 0) ? ref_flags(index, entry) : ref_db_flags(index, entry);
  endfunction

  function automatic il_entry_t default_entry(int bank, int index);
    return (bank == 0) ? DefaultTable[index] : DbDefaultTable[index];
  endfunction

  // Reference memory contents: the even and odd arrays by block bit, the value-11 arrays of
  // the double-binary code by couple
  int chan[2][3][KMax];
  int tails[2][NumTail];
  int ext[NumCopies][KMax];
  int dec[NumCopies][KMax];
  int ext11[NumCopies][KMax/2];

  // Half-iteration context seen by the SISO side
  int hi_k;
  int hi_len;
  bit hi_interleaved;
  bit hi_db;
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
  int db_swap_checks[2];
  int ext11_binary_uses;

  // Plane reads
  int pl_queue[$];
  int pl_checks;

  // Export area by buffer, stream (systematic, parity 1, parity 2), segment and position in
  // the segment, as written by the SISO side; -1 where nothing was written
  int expo[2][3][NumSiso][KMax/NumSiso];
  bit hi_export;
  int exp_next;
  int exp_done;
  int exp_gap_pct = 0;
  int exp_writes;

  // Read-back checks
  int rb_gap_pct = 0;
  int rb_checks;
  int rb_exp_checks;
  int rb_last_pair_checks[3];

  function automatic int position(int pair, int lane, int step);
    int natural_pos = lane * hi_len + 2 * pair + step;
    return hi_interleaved ? ref_pi(hi_k, hi_entry, natural_pos) : natural_pos;
  endfunction

  // Couple of window lane at step pair of a double-binary half-iteration
  function automatic int db_couple(int pair, int lane);
    int natural_couple = lane * (hi_len / 2) + pair;
    return hi_interleaved ? ref_db_pi(hi_k / 2, hi_entry, natural_couple) : natural_couple;
  endfunction

  // Block bit of member step of a double-binary step: A and B exchanged on odd interleaved steps
  function automatic int db_member(int pair, int lane, int step);
    int swap = (hi_interleaved && pair % 2 == 1) ? 1 : 0;
    return 2 * db_couple(pair, lane) + (step ^ swap);
  endfunction

  // Bit read or written by member step of lane at step pair, in either code
  function automatic int access_pos(int pair, int lane, int step);
    return hi_db ? db_member(pair, lane, step) : position(pair, lane, step);
  endfunction

  // A double-binary step never collides
  function automatic bit step_collides(int pair);
    int pe;
    int po;
    if (!hi_interleaved || hi_db) return 0;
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
    smem.wr_ext11 = '0;
    smem.wr_dec   = '0;
    smem.wr_oth   = '0;
    smem.exp_valid = 1'b0;
    smem.exp_parity2 = 1'b0;
    smem.exp_pair = '0;
    smem.exp_sys = '0;
    smem.exp_par = '0;
    hi_export = 1'b0;
    foreach (expo[buffer, stream, segment, offset]) expo[buffer][stream][segment][offset] = -1;
  end

  bit rd_accepted;
  bit wr_accepted;
  bit exp_accepted;
  bit siso_run;

  always @(negedge clk) begin
    if (!siso_run) begin
      smem.rd_valid  <= 1'b0;
      smem.wr_valid  <= 1'b0;
      smem.exp_valid <= 1'b0;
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
            smem.wr_ext11[lane] <= ExtWidth'($urandom);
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
      // Exports of the pairs in ascending order, held until taken like every SISO output.
      // The systematic lanes carry noise in a parity-2 write, which must not reach the
      // systematic and parity-1 word.
      if (!smem.exp_valid || exp_accepted) begin
        if (hi_export && exp_next < hi_len / 2 && $urandom_range(99) >= exp_gap_pct) begin
          smem.exp_valid   <= 1'b1;
          smem.exp_parity2 <= hi_interleaved;
          smem.exp_pair    <= PairWidth'(exp_next);
          for (int lane = 0; lane < NumSiso; lane++) begin
            for (int step = 0; step < 2; step++) begin
              smem.exp_sys[lane][step] <= LlrWidth'($urandom);
              smem.exp_par[lane][step] <= LlrWidth'($urandom);
            end
          end
          exp_next++;
        end else begin
          smem.exp_valid <= 1'b0;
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
    rd_accepted  = 1'b0;
    wr_accepted  = 1'b0;
    exp_accepted = 1'b0;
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
            // Value 11 of the couple, never swapped, zero in h=0 and for the binary code
            automatic int exp_apr11 = 0;
            if (hi_db && !hi_apr_zero) begin
              exp_apr11 = ext11[hi_rd_copy][db_couple(pending[3].pair, lane)];
            end
            if (exp_apr11 >= 0 && int'(smem.rd_apr11[lane]) != exp_apr11) begin
              fail($sformatf("pair %0d lane %0d: apr11 %0d/%0d", pending[3].pair, lane,
                             smem.rd_apr11[lane], exp_apr11));
            end
            for (int step = 0; step < 2; step++) begin
              automatic int pos = access_pos(pending[3].pair, lane, step);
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
          if (hi_db && hi_interleaved) db_swap_checks[pending[3].pair%2]++;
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
            if (hi_db) begin
              ext11[1-hi_rd_copy][db_couple(int'(smem.wr_pair), lane)] =
                  int'(smem.wr_ext11[lane]);
            end
            for (int step = 0; step < 2; step++) begin
              automatic int pos = access_pos(int'(smem.wr_pair), lane, step);
              ext[1-hi_rd_copy][pos] = int'(smem.wr_ext[lane][step]);
              dec[1-hi_rd_copy][pos] = int'(smem.wr_dec[lane][step]);
            end
          end
        end
        // Lane d exports into segment d at its own pair, element 0 even and element 1 odd
        if (smem.exp_valid) begin
          exp_accepted = 1'b1;
          exp_done++;
          exp_writes++;
          for (int lane = 0; lane < NumSiso; lane++) begin
            for (int step = 0; step < 2; step++) begin
              automatic int offset = 2 * int'(smem.exp_pair) + step;
              if (smem.exp_parity2) begin
                expo[hi_buf][2][lane][offset] = int'(smem.exp_par[lane][step]);
              end else begin
                expo[hi_buf][0][lane][offset] = int'(smem.exp_sys[lane][step]);
                expo[hi_buf][1][lane][offset] = int'(smem.exp_par[lane][step]);
              end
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

  // Binary half-iterations never touch the value-11 arrays
  always @(posedge clk) begin
    if (rst_n && siso_run && !hi_db &&
        (u_llr_mem.ext11_rd_req != '0 || u_llr_mem.ext11_wr_req != '0)) begin
      ext11_binary_uses++;
      fail("value-11 array used in a binary half-iteration");
    end
  end

  // Plane requests are checked exactly two cycles later
  int pl_age[$];
  always @(posedge clk) begin
    if (rst_n && mctl.pl_valid) pl_queue.push_back(int'(mctl.pl_copy) * 65536 + int'(mctl.pl_pair));
  end

  // Read-back results two cycles after the request: the channel word and the export word
  typedef struct {
    bit valid;
    int buffer;
    int stream;
    int pair;
    int odd;
    int len;
  } rb_request_t;
  rb_request_t rb_pipe[2];
  int rb_len;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 2; i++) rb_pipe[i].valid = 0;
    end else begin
      if (llr_rb.data_valid !== rb_pipe[1].valid) begin
        fail($sformatf("read-back data_valid %0b, expected %0b", llr_rb.data_valid,
                       rb_pipe[1].valid));
      end else if (rb_pipe[1].valid) begin
        automatic rb_request_t request = rb_pipe[1];
        for (int lane = 0; lane < NumSiso; lane++) begin
          automatic int offset = 2 * request.pair + request.odd;
          automatic int exp_chan = chan[request.buffer][request.stream][lane*request.len+offset];
          automatic int exp_soft = expo[request.buffer][request.stream][lane][offset];
          if (int'(llr_rb.data[lane]) != exp_chan) begin
            fail($sformatf("read-back buffer %0d stream %0d pair %0d odd %0d lane %0d: %0d/%0d",
                           request.buffer, request.stream, request.pair, request.odd, lane,
                           llr_rb.data[lane], exp_chan));
          end
          if (exp_soft >= 0) begin
            rb_exp_checks++;
            if (request.pair == request.len / 2 - 1) rb_last_pair_checks[request.stream]++;
            if (int'(llr_rb.exp_data[lane]) != exp_soft) begin
              fail($sformatf("export buffer %0d stream %0d pair %0d odd %0d lane %0d: %0d/%0d",
                             request.buffer, request.stream, request.pair, request.odd, lane,
                             llr_rb.exp_data[lane], exp_soft));
            end
          end
        end
        rb_checks++;
      end
      rb_pipe[1] = rb_pipe[0];
      rb_pipe[0] = '{
          valid: llr_rb.valid,
          buffer: int'(llr_rb.buf_sel),
          stream: int'(llr_rb.stream),
          pair: int'(llr_rb.pair),
          odd: int'(llr_rb.odd),
          len: rb_len
      };
    end
  end

  // Control side
  initial begin
    mctl.prepare = 1'b0;
    mctl.hi_start = 1'b0;
    mctl.buf_sel = 1'b0;
    mctl.interleaved = 1'b0;
    mctl.code = CodeBinary;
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
    llr_rb.valid = 1'b0;
    llr_rb.buf_sel = 1'b0;
    llr_rb.stream = '0;
    llr_rb.pair = '0;
    llr_rb.odd = 1'b0;
    tbl.commit_valid = 1'b0;
    tbl.commit_bank = 1'b0;
    tbl.commit_index = '0;
    tbl.commit_entry = '0;
    tbl.rb_bank = 1'b0;
    tbl.rb_index = '0;
    tbl.lk_valid = 1'b0;
    tbl.lk_bank = 1'b0;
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

  // Sub-windows ascending, pairs descending inside: 16 pairs of the binary code, or 32
  // couples of the double-binary code, the last sub-window holding the rest
  function automatic void build_read_order(int half_len, bit db);
    int sub = db ? DbSubWindowSteps : SubWindowPairs;
    rd_order.delete();
    for (int low = 0; low < half_len; low += sub) begin
      int high = (low + sub < half_len) ? low + sub - 1 : half_len - 1;
      for (int pair = high; pair >= low; pair--) rd_order.push_back(pair);
    end
  endfunction

  // A lead of zero starts with hi_start alone, otherwise prepare comes that many cycles earlier
  task automatic half_iteration(int k, il_entry_t entry, int buffer, bit interleaved, int rd_copy,
                                bit apr_zero, bit serialize, int lead, bit db = 1'b0,
                                bit with_export = 1'b0);
    longint start_cycle;
    int steps;
    int pulses_before = conflict_pulses;
    hi_k = k;
    hi_len = k / NumSiso;
    hi_interleaved = interleaved;
    hi_db = db;
    hi_serialize = serialize && interleaved;
    hi_rd_copy = rd_copy;
    hi_buf = buffer;
    hi_apr_zero = apr_zero;
    hi_entry = entry;
    build_read_order(hi_len / 2, db);
    rd_next = 0;
    wr_next = 0;
    rd_done = 0;
    wr_done = 0;
    exp_next = 0;
    exp_done = 0;
    hi_export = with_export;
    stall_cycles = 0;
    @(negedge clk);
    mctl.prepare = (lead > 0);
    mctl.hi_start = (lead == 0);
    mctl.buf_sel = 1'(buffer);
    mctl.interleaved = interleaved;
    mctl.code = db ? CodeDoubleBinary : CodeBinary;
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
    wait (rd_done == hi_len / 2 && wr_done == hi_len / 2 &&
          (!with_export || exp_done == hi_len / 2));
    repeat (8) @(negedge clk);
    siso_run  = 1'b0;
    hi_export = 1'b0;
    steps = hi_len / 2;
    $display("  K=%0d %s%s%s%s copy %0d lead %0d: %0d steps in %0d cycles, %0d stall cycles", k,
             db ? "double-binary " : "", interleaved ? "interleaved" : "natural",
             hi_serialize ? " serialized" : "", with_export ? " with export" : "", rd_copy,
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

  // Extrinsic contents of an earlier job are not defined
  function automatic void clear_reference();
    for (int copy = 0; copy < NumCopies; copy++) begin
      for (int pos = 0; pos < KMax; pos++) begin
        ext[copy][pos] = -1;
        dec[copy][pos] = -1;
      end
      for (int c = 0; c < KMax / 2; c++) ext11[copy][c] = -1;
    end
  endfunction

  // One job: load, three half-iterations with every copy both read and written, planes
  task automatic run_job(int k, il_entry_t entry, int buffer, bit serialize);
    int pulses_at_start = conflict_pulses;
    logic [1:0] flags = ref_flags(k / 64 - 1, entry);
    if (!flags[1]) fail($sformatf("test entry for K=%0d is not a bijection", k));
    if (serialize && flags[0]) fail($sformatf("test entry for K=%0d is contention-free", k));
    $display("Job K=%0d P=%0d Q=(%0d,%0d,%0d,%0d) cf %0b buffer %0d", k, entry.p, entry.q[0],
             entry.q[1], entry.q[2], entry.q[3], flags[0], buffer);
    clear_reference();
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

  // One double-binary job: load, natural and interleaved half-iterations over couples with
  // every copy read and written, the A/B swap of odd interleaved steps on both parities, the
  // value-11 arrays, planes. The conflict detector must never fire.
  task automatic run_db_job(int k, il_entry_t entry, int buffer);
    int pulses_at_start = conflict_pulses;
    int swaps_before[2] = db_swap_checks;
    logic [1:0] flags = ref_db_flags(k / 64 - 1, entry);
    if (flags != 2'b11) fail($sformatf("double-binary test entry for K=%0d is not a bijection", k));
    $display("Double-binary job K=%0d P=%0d Q=(%0d,%0d,%0d,%0d) buffer %0d", k, entry.p,
             entry.q[0], entry.q[1], entry.q[2], entry.q[3], buffer);
    check_model_db_pi(k, entry);
    clear_reference();
    load_buffer(buffer, k);
    half_iteration(k, entry, buffer, 1'b0, 0, 1'b1, 1'b0, 4, 1'b1);
    half_iteration(k, entry, buffer, 1'b1, 1, 1'b0, 1'b0, $urandom_range(4), 1'b1);
    check_planes(k);
    half_iteration(k, entry, buffer, 1'b0, 0, 1'b0, 1'b0, 0, 1'b1);
    check_planes(k);
    half_iteration(k, entry, buffer, 1'b1, 1, 1'b0, 1'b0, 3, 1'b1);
    check_planes(k);
    if (conflict_pulses != pulses_at_start) begin
      fail($sformatf("conflict detector fired %0d times on a double-binary bijection",
                     conflict_pulses - pulses_at_start));
    end
    if (db_swap_checks[0] == swaps_before[0] || db_swap_checks[1] == swaps_before[1]) begin
      fail("interleaved double-binary steps of both parities not checked");
    end
  endtask

  // Read-out of a whole buffer through the read-back port, with gaps, and its tail LLRs
  task automatic readback_buffer(int buffer, int k);
    int len = k / NumSiso;
    int checks_before = rb_checks;
    @(negedge clk);
    llr_rb.buf_sel = 1'(buffer);
    rb_len = len;
    @(negedge clk);
    for (int index = 0; index < NumTail; index++) begin
      if (int'(llr_rb.tail[index]) != tails[buffer][index]) begin
        fail($sformatf("read-back tail %0d of buffer %0d", index, buffer));
      end
    end
    for (int stream = 0; stream < 3; stream++) begin
      for (int pair = 0; pair < len / 2; pair++) begin
        for (int odd = 0; odd < 2; odd++) begin
          while ($urandom_range(99) < rb_gap_pct) begin
            llr_rb.valid = 1'b0;
            @(negedge clk);
          end
          llr_rb.valid = 1'b1;
          llr_rb.stream = 2'(stream);
          llr_rb.pair = PairWidth'(pair);
          llr_rb.odd = 1'(odd);
          @(negedge clk);
        end
      end
    end
    llr_rb.valid = 1'b0;
    repeat (4) @(negedge clk);
    if (rb_checks - checks_before != 3 * len) begin
      fail($sformatf("read-out of buffer %0d checked %0d words of %0d", buffer,
                     rb_checks - checks_before, 3 * len));
    end
    $display("  read-out of buffer %0d at K=%0d: %0d words", buffer, k, rb_checks - checks_before);
  endtask

  // Export job: load, two full iterations that write the exports with the decode while the
  // other buffer is read out (readout_k of zero skips that), then the read-out of this buffer.
  // The last natural half-iteration leaves the systematic and parity-1 words, the last
  // interleaved one the parity-2 words.
  task automatic run_export_job(int k, il_entry_t entry, int buffer, bit serialize, bit db,
                                int readout_k);
    $display("Export job %sK=%0d P=%0d buffer %0d%s", db ? "double-binary " : "", k, entry.p,
             buffer, serialize ? " serialized" : "");
    clear_reference();
    load_buffer(buffer, k);
    fork
      begin
        half_iteration(k, entry, buffer, 1'b0, 0, 1'b1, serialize, 4, db, 1'b1);
        half_iteration(k, entry, buffer, 1'b1, 1, 1'b0, serialize, 3, db, 1'b1);
        half_iteration(k, entry, buffer, 1'b0, 0, 1'b0, serialize, 0, db, 1'b1);
        half_iteration(k, entry, buffer, 1'b1, 1, 1'b0, serialize, 3, db, 1'b1);
      end
      if (readout_k > 0) readback_buffer(1 - buffer, readout_k);
    join
    readback_buffer(buffer, k);
  endtask

  // Lane check of the conflict detector. Forcing the lane rotation of one walk to zero makes
  // its reference segment differ from the route on every step, while the routes stay right:
  // each step of that side must pulse conflict and split, and the data checks still hold.
  task automatic misroute_job(int k, il_entry_t entry, int buffer, bit db = 1'b0);
    int pulses_before;
    int steps = k / NumSiso / 2;
    $display("Lane check %sK=%0d P=%0d with forced lane rotations", db ? "double-binary " : "",
             k, entry.p);
    clear_reference();
    load_buffer(buffer, k);
    half_iteration(k, entry, buffer, 1'b0, 0, 1'b1, 1'b0, 4, db);

    force u_il_agen.u_rd_walk.lane_rotation = '0;
    misroute_rd   = 1'b1;
    pulses_before = conflict_pulses;
    half_iteration(k, entry, buffer, 1'b1, 1, 1'b0, 1'b0, 4, db);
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
    half_iteration(k, entry, buffer, 1'b0, 0, 1'b0, 1'b0, 4, db);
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
    half_iteration(k, entry, buffer, 1'b1, 1, 1'b0, 1'b0, 4, db);
    if (conflict_pulses != pulses_before) fail("conflict pulses after the forced rotations");
    check_planes(k);
  endtask

  // Table checks
  // Q moved within their residue classes so that r -> (P*r + Q[r]) mod 4 is a random
  // permutation for the entry's P, whatever P is
  function automatic il_entry_t db_fit_q(il_entry_t entry, int n);
    int perm[4] = '{0, 1, 2, 3};
    perm.shuffle();
    for (int r = 0; r < 4; r++) begin
      int q = $urandom_range(n - 1);
      q = q - q % 4 + ((perm[r] - int'(entry.p) * r) % 4 + 4) % 4;
      entry.q[r] = IlWidth'(q);
    end
    return entry;
  endfunction

  // Random entry of the double-binary bank at index that is a bijection
  function automatic il_entry_t db_valid_entry(int index);
    int n = 32 * (index + 1);
    il_entry_t entry;
    int p = $urandom_range(n - 1) | 1;
    while (ref_gcd(p, n) != 1) p = (p + 2) % n;
    entry.p = IlWidth'(p);
    return db_fit_q(entry, n);
  endfunction

  // Entry of the double-binary bank for commit trial kind: valid ones and every way to fail,
  // each failure alone
  function automatic il_entry_t db_trial_entry(int index, int kind);
    int n = 32 * (index + 1);
    il_entry_t entry = db_valid_entry(index);
    case (kind)
      // P even (N is always even), with the mod-4 map a permutation
      1: begin
        entry.p = IlWidth'(2 * $urandom_range(1, n / 2 - 1));
        entry   = db_fit_q(entry, n);
      end
      // P odd and a multiple of an odd factor f of N
      2: begin
        int m = index + 1;
        int f = 3;
        while (m % f != 0) f += 2;
        entry.p = IlWidth'(f * (2 * $urandom_range(n / (2 * f) - 1) + 1));
        entry   = db_fit_q(entry, n);
      end
      // Mod-4 map not a permutation: residue s lands on the class of residue r
      3: begin
        int r = $urandom_range(3);
        int s = (r + 1 + $urandom_range(2)) % 4;
        int target = (int'(entry.p) * r + int'(entry.q[r])) % 4;
        int q = int'(entry.q[s]);
        q = q - q % 4 + ((target - int'(entry.p) * s) % 4 + 4) % 4;
        entry.q[s] = IlWidth'(q);
      end
      // Range: P of 0, P at or above N, a Q at or above N (all still below K)
      4: begin
        entry.p = '0;
        entry   = db_fit_q(entry, n);
      end
      // P + N keeps gcd(P, N) and the mod-4 map
      5: entry.p = entry.p + IlWidth'(n);
      6: begin
        int r = $urandom_range(3);
        entry.q[r] = entry.q[r] + IlWidth'(n);
      end
      // Edges: P = N-1 and every Q = N-1, which maps r to 3 - r
      7: begin
        entry.p = IlWidth'(n - 1);
        for (int r = 0; r < 4; r++) entry.q[r] = IlWidth'(n - 1);
      end
      default: ;
    endcase
    return entry;
  endfunction

  // One commit to a bank, with lookups in every cycle it runs and the read-back after it,
  // and the same index of the other bank unchanged
  task automatic commit_and_check(int bank, int index, il_entry_t entry);
    il_entry_t old_entry;
    il_entry_t other_entry;
    logic [1:0] old_flags;
    logic [1:0] other_flags;
    logic [1:0] flags;
    bit saw_busy_low;
    int busy_cycles;
    @(negedge clk);
    tbl.rb_bank  = 1'(1 - bank);
    tbl.rb_index = TableIndexWidth'(index);
    @(negedge clk);
    other_entry = tbl.rb_entry;
    other_flags = {tbl.rb_ok, tbl.rb_cf};
    tbl.rb_bank = 1'(bank);
    @(negedge clk);
    old_entry = tbl.rb_entry;
    old_flags = {tbl.rb_ok, tbl.rb_cf};
    tbl.commit_valid = 1'b1;
    tbl.commit_bank = 1'(bank);
    tbl.commit_index = TableIndexWidth'(index);
    tbl.commit_entry = entry;
    @(negedge clk);
    tbl.commit_valid = 1'b0;
    tbl.commit_bank = 1'(1 - bank);
    // Lookups every cycle while the commit runs: busy means the old entry
    saw_busy_low = 0;
    busy_cycles = 0;
    while (!saw_busy_low) begin
      bit busy_now;
      busy_now = tbl.commit_busy;
      if (busy_now) busy_cycles++;
      tbl.lk_valid = 1'b1;
      tbl.lk_bank  = 1'(bank);
      tbl.lk_index = TableIndexWidth'(index);
      @(negedge clk);
      tbl.lk_valid = 1'b0;
      tbl.lk_bank  = 1'(1 - bank);
      if (busy_now) begin
        if (tbl.lk_entry !== old_entry || {tbl.lk_ok, tbl.lk_cf} !== old_flags)
          fail("lookup during commit did not return the old entry");
      end else begin
        saw_busy_low = 1;
      end
    end
    if (busy_cycles > 40) fail($sformatf("commit busy for %0d cycles", busy_cycles));
    flags = ref_bank_flags(bank, index, entry);
    if (tbl.lk_entry !== entry || {tbl.lk_ok, tbl.lk_cf} !== flags)
      fail($sformatf(
           "lookup after commit, bank %0d index %0d P %0d: flags %b expected %b",
           bank,
           index,
           entry.p,
           {
             tbl.lk_ok, tbl.lk_cf
           },
           flags
           ));
    @(negedge clk);
    if (tbl.rb_entry !== entry || {tbl.rb_ok, tbl.rb_cf} !== flags)
      fail($sformatf("read-back after commit, bank %0d index %0d", bank, index));
    tbl.rb_bank = 1'(1 - bank);
    @(negedge clk);
    if (tbl.rb_entry !== other_entry || {tbl.rb_ok, tbl.rb_cf} !== other_flags)
      fail($sformatf("commit to bank %0d index %0d changed the other bank", bank, index));
    tbl.lk_valid = 1'b1;
    tbl.lk_bank  = 1'(1 - bank);
    @(negedge clk);
    tbl.lk_valid = 1'b0;
    if (tbl.lk_entry !== other_entry || {tbl.lk_ok, tbl.lk_cf} !== other_flags)
      fail($sformatf("commit to bank %0d index %0d changed the other bank's lookup", bank, index));
  endtask

  // Table checks
  task automatic table_tests();
    il_entry_t entry;
    logic [1:0] flags;
    int db_outcomes[2];
    // Defaults of both banks after reset
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < TableEntries; index++) begin
        @(negedge clk);
        tbl.rb_bank = 1'(bank);
        tbl.rb_index = TableIndexWidth'(index);
        tbl.lk_valid = 1'b1;
        tbl.lk_bank = 1'(bank);
        tbl.lk_index = TableIndexWidth'(index);
        @(negedge clk);
        tbl.lk_valid = 1'b0;
        entry = default_entry(bank, index);
        flags = ref_bank_flags(bank, index, entry);
        if (!tbl.lk_done) fail("lk_done missing");
        if (tbl.rb_entry !== entry || {tbl.rb_ok, tbl.rb_cf} !== flags)
          fail($sformatf("default read-back bank %0d index %0d", bank, index));
        if (tbl.lk_entry !== entry || {tbl.lk_ok, tbl.lk_cf} !== flags)
          fail($sformatf("default lookup bank %0d index %0d", bank, index));
        if (bank == 1 && index >= 3 && flags != 2'b11)
          fail($sformatf("default double-binary entry %0d is not a bijection", index));
        if (bank == 1) begin
          int p;
          int q[4];
          void'(wk_model_dpi_pkg::wk_dpi_db_tbl_default(index, p, q[0], q[1], q[2], q[3]));
          if (int'(entry.p) != p || int'(entry.q[0]) != q[0] || int'(entry.q[1]) != q[1] ||
              int'(entry.q[2]) != q[2] || int'(entry.q[3]) != q[3])
            fail($sformatf("double-binary default entry %0d differs from the model's", index));
        end
      end
    end
    // Commits of valid, not contention-free and invalid entries to the binary bank
    for (int trial = 0; trial < 300; trial++) begin
      int index = $urandom_range(TableEntries - 1);
      int k = 64 * (index + 1);
      int kind = trial % 6;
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
      commit_and_check(0, index, entry);
    end
    // Commits to the double-binary bank: valid entries, P even, gcd and mod-4 map failures,
    // P and Q out of range, and the edges
    db_outcomes = '{0, 0};
    for (int trial = 0; trial < 320; trial++) begin
      int index = $urandom_range(TableEntries - 1);
      int kind = trial % 8;
      // A gcd failure needs an odd factor in N = 32 * (index + 1)
      if (kind == 2) begin
        while (((index + 1) & index) == 0) index = $urandom_range(TableEntries - 1);
      end
      entry = db_trial_entry(index, kind);
      flags = ref_db_flags(index, entry);
      if ((kind == 0 || kind == 7) != flags[1])
        fail($sformatf("double-binary trial kind %0d gave flags %b", kind, flags));
      db_outcomes[flags[1]]++;
      commit_and_check(1, index, entry);
    end
    // The default bank entries used by the decode tests are committed again unchanged
    for (int bank = 0; bank < 2; bank++) begin
      commit_and_check(bank, 3, default_entry(bank, 3));
    end
    $display("Table: defaults of both banks, 300 binary and 320 double-binary commits checked",
             " (%0d double-binary bijections, %0d refused)", db_outcomes[1], db_outcomes[0]);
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

    // Double-binary walks over couples: the default bank entry and a random bijection at
    // each size, part of them with gaps on the SISO side
    begin
      int db_sizes[5] = '{256, 576, 1024, 6144, 8192};
      foreach (db_sizes[i]) begin
        automatic int k = db_sizes[i];
        run_db_job(k, DbDefaultTable[k/64-1], i % 2);
        rd_gap_pct = (i % 2 == 0) ? 25 : 0;
        wr_gap_pct = (i % 2 == 0) ? 35 : 0;
        run_db_job(k, db_valid_entry(k / 64 - 1), 1 - i % 2);
        rd_gap_pct = 0;
        wr_gap_pct = 0;
      end
    end

    // The same K and entry for both codes in a row, so the set-up follows the code, and a
    // double-binary entry with every Q odd
    begin
      automatic il_entry_t both = make_entry(1024, 45, 0, 8, 4, 12);
      run_job(1024, both, 0, 1'b0);
      run_db_job(1024, both, 0);
      run_job(1024, both, 1, 1'b0);
      run_db_job(576, make_entry(288, 5, 1, 3, 5, 7), 1);
    end

    misroute_job(576, DbDefaultTable[8], 0, 1'b1);
    misroute_job(6144, db_valid_entry(95), 1, 1'b1);

    // Soft-output export into both buffers, K=8192 filling every pair of the area. Each later
    // job reads the other buffer out during its decode, one with stalls on the SISO side.
    run_export_job(8192, make_entry(8192, coprime_p(8192, 3131), 3, 7, 11, 4095), 0, 1'b0, 1'b0,
                   0);
    exp_gap_pct = 30;
    rb_gap_pct  = 20;
    run_export_job(320, DefaultTable[4], 1, 1'b0, 1'b0, 8192);
    exp_gap_pct = 0;
    run_export_job(2048, make_entry(2048, 301, 2, 7, 5, 10), 0, 1'b1, 1'b0, 320);
    rb_gap_pct = 0;
    run_export_job(1024, DbDefaultTable[15], 1, 1'b0, 1'b1, 2048);
    readback_buffer(0, 2048);
    foreach (rb_last_pair_checks[stream]) begin
      if (rb_last_pair_checks[stream] == 0) begin
        fail($sformatf("no export of stream %0d read back at the last pair", stream));
      end
    end

    $display("%0d read steps checked (%0d even and %0d odd interleaved double-binary), %0d plane",
             data_checks, db_swap_checks[0], db_swap_checks[1], pl_checks, " reads checked");
    $display("%0d export writes, %0d read-back words checked with %0d export lanes",
             exp_writes, rb_checks, rb_exp_checks);
    if (errors == 0 && data_checks > 0 && rb_exp_checks > 0) begin
      $display("PASS tb_il NumSiso=%0d", NumSiso);
      $finish;
    end else begin
      $display("FAIL tb_il NumSiso=%0d: %0d errors", NumSiso, errors);
      $fatal(1);
    end
  end
endmodule
