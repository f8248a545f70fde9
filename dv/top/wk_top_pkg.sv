// Shared state of the top-level testbench: system memory, fault rules, jobs
package wk_top_pkg;
  import wk_pkg::*;

  // Reference model
  import "DPI-C" function int wk_top_tbl_default(
    input  int index,
    output int p,
    output int q0,
    output int q1,
    output int q2,
    output int q3
  );
  import "DPI-C" function int wk_top_tbl_check(
    input  int k,
    input  int p,
    input  int q0,
    input  int q1,
    input  int q2,
    input  int q3,
    output int contention_free
  );
  import "DPI-C" function int wk_top_gen(
    input int  k,
    input int  rv,
    input int  e,
    input int  p,
    input int  q0,
    input int  q1,
    input int  q2,
    input int  q3,
    input int  channel,
    input real es_n0_db,
    input int  seed,
    input int  max_iter,
    input int  early_term,
    input int  nwin
  );
  import "DPI-C" function int wk_top_gen_code(
    input int  code,
    input int  k,
    input int  rv,
    input int  e,
    input int  p,
    input int  q0,
    input int  q1,
    input int  q2,
    input int  q3,
    input int  channel,
    input real es_n0_db,
    input int  seed,
    input int  max_iter,
    input int  early_term,
    input int  nwin
  );
  import "DPI-C" function int wk_top_db_tbl_default(
    input  int index,
    output int p,
    output int q0,
    output int q1,
    output int q2,
    output int q3
  );
  import "DPI-C" function int wk_top_db_tbl_check(
    input int k,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3
  );

  // HARQ steps of either code
  import "DPI-C" function void wk_top_hq_encode(
    input int code,
    input int k,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input byte unsigned payload[],
    output byte unsigned cbits[]
  );
  import "DPI-C" function void wk_top_hq_rate_match(
    input int code,
    input int k,
    input int rv,
    input int e,
    input byte unsigned cbits[],
    output byte unsigned bits[]
  );
  import "DPI-C" function void wk_top_hq_derate(
    input int code,
    input int k,
    input int rv,
    input int e,
    input byte burst[],
    input byte stored[],
    input int combine,
    output byte cb[]
  );
  import "DPI-C" function int wk_top_hq_decode(
    input int code,
    input int k,
    input int nwin,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input int max_iter,
    input int early_term,
    input byte cb[],
    output byte unsigned payload[],
    output int half_iters,
    output int crc_pass,
    output int crc_rem,
    output int conflict
  );
  import "DPI-C" function void wk_top_hq_record_build(
    input int code,
    input int pid,
    input int ndi,
    input int k,
    input int seq,
    input byte cb[],
    output byte unsigned record[]
  );
  import "DPI-C" function int wk_top_hq_record_check(
    input int code,
    input byte unsigned record[],
    input int pid,
    input int ndi,
    input int k,
    input int seq
  );
  import "DPI-C" function int wk_top_hq_record_load(
    input int code,
    input int k,
    input int rv,
    input int e,
    input byte burst[],
    input int combine,
    input byte unsigned record[],
    input int pid,
    input int ndi,
    input int seq,
    output byte cb[]
  );

  // Export decode of either code and mode, with the job's E soft-output bytes
  import "DPI-C" function int wk_top_se_expect(
    input int code,
    input int log_map,
    input int k,
    input int nwin,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input int max_iter,
    input int early_term,
    input int rv,
    input int e,
    input byte cb[],
    input byte burst[],
    output byte unsigned payload[],
    output byte soft_bytes[],
    output int half_iters,
    output int crc_pass,
    output int crc_rem,
    output int conflict
  );

  import "DPI-C" function int wk_top_llr(input int index);
  import "DPI-C" function void wk_top_cb_copy(output byte cb[]);
  import "DPI-C" function void wk_top_llr_scale(input real scale);
  import "DPI-C" function int wk_top_decoded(input int index);
  import "DPI-C" function int wk_top_res(input int field);

  localparam int ResHalfIters = 0;
  localparam int ResCrcPass = 1;
  localparam int ResCrcRem = 2;
  localparam int ResConflict = 3;

  typedef enum int {
    ChanAwgn = 0,
    ChanRandom = 1,
    ChanSaturated = 2,
    ChanZero = 3
  } channel_e;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [AxiDataWidth-1:0] line_t;
  typedef logic [AxiStrbWidth-1:0] strb_t;

  // Clock count, kept by the testbench top
  longint unsigned cycle;

  // Failures of the bound checker and the bus models
  int check_errors;

  // System memory, one entry per 32-byte line
  line_t mem_line[addr_t];
  strb_t mem_written[addr_t];

  function automatic void mem_write_byte(addr_t addr, logic [7:0] value);
    addr_t line_addr = addr >> 5;
    line_t line = mem_line.exists(line_addr) ? mem_line[line_addr] : '0;
    line[addr[4:0]*8+:8] = value;
    mem_line[line_addr]  = line;
  endfunction

  function automatic logic [7:0] mem_read_byte(addr_t addr);
    addr_t line_addr = addr >> 5;
    if (!mem_line.exists(line_addr)) return 8'h00;
    return mem_line[line_addr][addr[4:0]*8+:8];
  endfunction

  function automatic void mem_write_word(addr_t addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) mem_write_byte(addr + addr_t'(i), value[i*8+:8]);
  endfunction

  function automatic logic [31:0] mem_read_word(addr_t addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[i*8+:8] = mem_read_byte(addr + addr_t'(i));
    return value;
  endfunction

  // Clears bytes and their written marks, for a buffer that a later job uses again
  function automatic void mem_forget(addr_t addr, int bytes);
    for (int i = 0; i < bytes; i++) begin
      addr_t byte_addr = addr + addr_t'(i);
      addr_t line_addr = byte_addr >> 5;
      if (mem_written.exists(line_addr)) mem_written[line_addr][byte_addr[4:0]] = 1'b0;
      mem_write_byte(byte_addr, 8'h00);
    end
  endfunction

  function automatic bit mem_byte_written(addr_t addr);
    addr_t line_addr = addr >> 5;
    if (!mem_written.exists(line_addr)) return 1'b0;
    return mem_written[line_addr][addr[4:0]];
  endfunction

  // Bus settings of the memory model
  int read_latency = 20;
  int write_latency = 8;
  int backpressure_pct = 0;
  int response_gap_pct = 0;

  // Reordering across IDs, off unless a test sets it. Each burst then waits up to
  // reorder_delay extra cycles, and with reorder_interleave read beats of different IDs
  // interleave.
  bit reorder;
  int reorder_delay = 0;
  bit reorder_interleave;

  // Reserved bursts, checked at the port when set: the write clients other than the completion
  // writer and the read clients other than the descriptor fetch (IDs 2 and up) never have more
  // than 7 and 15 bursts outstanding
  bit check_reserve;
  int reserve_max_writes;
  int reserve_max_reads;
  int reserve_overruns;

  // A fault rule: an error response or a held response on bursts that touch [lo, hi). A
  // write rule with a negative nth paces the B responses of the range hold cycles apart.
  // A rule with an id picks the nth burst on that AXI ID instead of an address, and a rule
  // with until_release set holds its burst until release_hold() is called, or until every
  // rule in its release_after list has seen its burst taken. A rule with watch set changes
  // nothing and only notes that cycle. Responses stay in order within an ID, so a held burst
  // also holds every later burst of its ID.
  class wk_top_fault;
    bit is_write;
    addr_t lo;
    addr_t hi;
    int nth;
    logic [1:0] resp;
    int hold;
    int count;
    bit fired;
    longint unsigned fire_cycle;
    longint unsigned release_cycle;
    longint unsigned beat_cycles[$];
    int id = -1;
    bit until_release;
    bit released;
    int held_id = -1;
    bit watch;
    wk_top_fault release_after[$];

    // Cycle in which the selected burst was taken whole: its last write beat, or its read
    // address. 0 until then.
    longint unsigned taken_cycle;

    function new(bit is_write, addr_t lo, addr_t hi, int nth, logic [1:0] resp, int hold);
      this.is_write = is_write;
      this.lo = lo;
      this.hi = hi;
      this.nth = nth;
      this.resp = resp;
      this.hold = hold;
    endfunction

    // Last beat or response of the region before a cycle, 0 when none
    function longint unsigned last_beat_before(longint unsigned limit);
      longint unsigned found = 0;
      foreach (beat_cycles[i]) if (beat_cycles[i] < limit) found = beat_cycles[i];
      return found;
    endfunction

    function bit touches(addr_t addr, int len);
      addr_t first = {addr[AddrWidth-1:5], 5'd0};
      addr_t last = first + addr_t'((len + 1) * BeatBytes - 1);
      return (last >= lo) && (first < hi);
    endfunction

    function bit selects(bit write, int burst_id, addr_t addr, int len);
      if (write != is_write) return 1'b0;
      if (id >= 0) return burst_id == id;
      return touches(addr, len);
    endfunction

    function void release_hold();
      if (!released) begin
        released = 1'b1;
        release_cycle = cycle;
      end
    endfunction

    function bit triggered();
      if (release_after.size() == 0) return 1'b0;
      foreach (release_after[i]) if (release_after[i].taken_cycle == 0) return 1'b0;
      return 1'b1;
    endfunction

    function void note_taken();
      if (taken_cycle == 0) taken_cycle = cycle;
    endfunction
  endclass

  wk_top_fault faults[$];

  // Write and read events seen at the memory port
  typedef struct {
    longint unsigned cycle;
    addr_t addr;
    int len;
    logic [1:0] resp;
    int id;
  } bus_event_t;

  bus_event_t b_events[$];
  bus_event_t ar_events[$];
  bus_event_t aw_events[$];

  // Every write burst at the port in AW order, with the cycle of its B response (0 until then)
  typedef struct {
    longint unsigned aw_cycle;
    longint unsigned b_cycle;
    int id;
    addr_t addr;
    int len;
  } wr_seen_t;

  wr_seen_t wr_seen[$];

  typedef class wk_top_packet;

  // One job and what the scoreboard expects of it
  class wk_top_job;
    int queue;
    int index;
    logic [15:0] tag;
    logic [7:0] opcode = OpDecode;
    bit code;
    bit log_map;
    int k;
    int e;
    int rv;
    int max_iter;
    bit early_term;
    bit combine;
    bit harq;
    bit ndi;
    logic [7:0] pid;
    logic [15:0] seq;
    addr_t in_addr;
    addr_t out_addr;
    bit export_soft;
    addr_t soft_addr = '0;
    logic [31:0] extra_word[int];
    int out_bytes;
    logic [7:0] expect_out[];

    // Expected record
    logic [7:0] status;
    logic [7:0] flags;
    logic [7:0] flag_mask = 8'hFF;
    logic [7:0] detail;
    logic [7:0] half_iters;
    logic [23:0] crc_rem;
    bit check_output;
    bit expect_tag = 1'b1;

    // HARQ record: checked byte for byte at completion when rec_check is set, and then
    // expect_rec must have been written back unless rec_written is clear
    wk_top_packet packet;
    addr_t rec_addr;
    int rec_bytes;
    bit rec_check;
    bit rec_written;
    logic [7:0] expect_rec[];

    // Soft output: E bytes compared at completion when soft_check is set and the job decoded.
    // soft_saturated lists the bytes whose stored and burst LLRs saturated when combined.
    bit soft_check;
    logic [7:0] expect_soft[];
    int soft_saturated[$];

    // Completion slot, and the cycles of the record's write address and of a queue or global
    // reset that dropped the job, 0 until seen
    bit soft_watched;
    addr_t cpl_addr;
    bit cpl_known;
    longint unsigned record_aw;
    longint unsigned record_accepted;
    longint unsigned dropped;

    // Seen
    longint unsigned posted_cycle;
    bit done;
    longint unsigned done_cycle;
    logic [CplWidth-1:0] record;

    function logic [31:0] word(int w);
      logic [31:0] value;
      case (w)
        0:
        value = {
          4'd0,
          4'(rv),
          3'd0,
          5'(max_iter),
          1'b0,
          export_soft,
          log_map,
          code,
          early_term,
          ndi,
          harq,
          combine,
          opcode
        };
        1: value = {tag, 2'd0, 14'(k)};
        2: value = 32'(e);
        3: value = {seq, 8'd0, pid};
        4: value = in_addr[31:0];
        5: value = {16'd0, in_addr[47:32]};
        6: value = out_addr[31:0];
        7: value = {16'd0, out_addr[47:32]};
        8: value = soft_addr[31:0];
        9: value = {16'd0, soft_addr[47:32]};
        default: value = '0;
      endcase
      if (extra_word.exists(w)) value = value ^ extra_word[w];
      return value;
    endfunction

    function string name();
      string flags = "";
      if (combine || harq) flags = $sformatf(" pid %0d", pid);
      if (combine) flags = {flags, " COMBINE"};
      if (harq) flags = {flags, " HARQ"};
      if (code) flags = {flags, " DB"};
      if (log_map) flags = {flags, " LOG_MAP"};
      if (export_soft) flags = {flags, " EXPORT"};
      return $sformatf(
          "q%0d[%0d] tag %04h K=%0d E=%0d rv=%0d%s", queue, index, tag, k, e, rv, flags
      );
    endfunction
  endclass

  // Address space for buffers, handed out upward from a base with guard gaps
  addr_t alloc_next = 48'h0000_1000_0000;

  function automatic addr_t alloc(int bytes, int misalign);
    addr_t addr = alloc_next + addr_t'(misalign);
    alloc_next = ((addr + addr_t'(bytes) + 48'h1FF) >> 8) << 8;
    return addr;
  endfunction

  // HARQ record regions that the memory model watches
  addr_t rec_lo[$];
  addr_t rec_hi[$];

  // Contents of a record region when a write of its header got its OKAY response
  class wk_top_snap;
    int region;
    longint unsigned cycle;
    logic [7:0] bytes[];
    bit taken;
  endclass

  wk_top_snap snaps[$];

  function automatic int rec_region(addr_t addr);
    foreach (rec_lo[i]) if (addr >= rec_lo[i] && addr < rec_hi[i]) return i;
    return -1;
  endfunction

  function automatic int watch_record(addr_t addr, int bytes);
    int region = rec_region(addr);
    if (region >= 0) begin
      if (rec_hi[region] < addr + addr_t'(bytes)) rec_hi[region] = addr + addr_t'(bytes);
      return region;
    end
    rec_lo.push_back(addr);
    rec_hi.push_back(addr + addr_t'(bytes));
    return rec_lo.size() - 1;
  endfunction

  // Regions that a burst of len+1 beats at addr touches
  function automatic bit burst_touches(addr_t addr, int len, addr_t lo, addr_t hi);
    addr_t first = {addr[AddrWidth-1:5], 5'd0};
    addr_t last = first + addr_t'((len + 1) * BeatBytes - 1);
    return (last >= lo) && (first < hi);
  endfunction

  // Soft-output buffers and the write bursts that concern them. The memory model logs every
  // burst on the soft-output IDs (interface specification, AXI IDs and held responses) and
  // every other burst that touches a soft-output buffer, with the bytes its strobes cover.
  localparam int SoftIdFirst = 8;
  localparam int SoftIdLast = 9;

  typedef struct {
    longint unsigned aw_cycle;
    longint unsigned b_cycle;
    int id;
    addr_t addr;
    int len;
    logic [1:0] resp;
    longint first;
    longint last;
    int bytes;
    bit data_done;
  } wr_burst_t;

  wr_burst_t wr_log[$];
  longint unsigned soft_lo[$];
  longint unsigned soft_hi[$];

  function automatic bit soft_id(int id);
    return id >= SoftIdFirst && id <= SoftIdLast;
  endfunction

  // A buffer may end exactly at 2^48, so the bounds are kept as longint
  function automatic void soft_region(addr_t lo, int bytes);
    soft_lo.push_back(longint'(lo));
    soft_hi.push_back(longint'(lo) + longint'(bytes));
  endfunction

  function automatic bit soft_touched(addr_t addr, int len);
    longint unsigned first = longint'({addr[AddrWidth-1:5], 5'd0});
    longint unsigned last = first + longint'((len + 1) * BeatBytes - 1);
    foreach (soft_lo[i]) if (last >= soft_lo[i] && first < soft_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Soft-output buffer that holds the byte range [first, last], or -1
  function automatic int soft_holding(longint first, longint last);
    foreach (soft_lo[i]) begin
      if (first >= longint'(soft_lo[i]) && last < longint'(soft_hi[i])) return i;
    end
    return -1;
  endfunction

  // Index of a new burst in the write log, or -1 when it concerns no soft output
  function automatic int log_write(int id, addr_t addr, int len, logic [1:0] resp);
    wr_burst_t entry;
    if (!soft_id(id) && !soft_touched(addr, len)) return -1;
    entry.aw_cycle = cycle;
    entry.b_cycle = 0;
    entry.id = id;
    entry.addr = addr;
    entry.len = len;
    entry.resp = resp;
    entry.first = -1;
    entry.last = -1;
    entry.bytes = 0;
    entry.data_done = 1'b0;
    wr_log.push_back(entry);
    return wr_log.size() - 1;
  endfunction

  function automatic void log_strobes(int index, addr_t line_addr, strb_t strb);
    for (int b = 0; b < BeatBytes; b++) begin
      if (strb[b]) begin
        longint addr = longint'({line_addr, 5'd0}) + longint'(b);
        if (wr_log[index].first < 0 || addr < wr_log[index].first) wr_log[index].first = addr;
        if (addr > wr_log[index].last) wr_log[index].last = addr;
        wr_log[index].bytes++;
      end
    end
  endfunction

  // Export jobs in the order they were built. From the write address of its completion record
  // on, a job takes no further soft-output burst.
  wk_top_job soft_jobs[$];
  int soft_port_errors;

  // Posted jobs whose completion record has not been issued, in posting order. A descriptor
  // slot may be posted again before the record of its last job is written, so a record line
  // belongs to the oldest job waiting on it.
  wk_top_job cpl_waiting[$];

  // Posted jobs with HARQ set, which may write a record back
  wk_top_job harq_posted[$];

  // Soft-output bytes at positions whose combined LLR saturated, matched against the model by
  // the scoreboard (cp_se_combine_saturated)
  int se_saturated_checked;

  localparam int CplIdLast = 1;

  function automatic void soft_fail(string what);
    if (soft_port_errors < 8) $display("[%0d] ERROR %s", cycle, what);
    soft_port_errors++;
    check_errors++;
  endfunction

  // A burst of len+1 beats at addr against a byte range whose end may be 2^48
  function automatic bit burst_reaches(addr_t addr, int len, longint lo, longint hi);
    longint first = longint'({addr[AddrWidth-1:5], 5'd0});
    longint last = first + longint'((len + 1) * BeatBytes - 1);
    return last >= lo && first < hi;
  endfunction

  // A logged burst of a job's soft output: issued after the job was posted, with strobes in
  // its buffer, or beats over it while its data is still to come
  function automatic bit soft_burst_of(wk_top_job job, int index);
    longint lo = longint'(job.soft_addr);
    longint hi = lo + longint'(job.e);
    if (!job.cpl_known || wr_log[index].aw_cycle < job.posted_cycle) return 1'b0;
    if (wr_log[index].data_done) begin
      return wr_log[index].first >= 0 && wr_log[index].last >= lo && wr_log[index].first < hi;
    end
    return burst_reaches(wr_log[index].addr, wr_log[index].len, lo, hi);
  endfunction

  function automatic bit soft_open_at(wk_top_job job, longint unsigned at);
    if (job.record_aw != 0 && at >= job.record_aw) return 1'b0;
    if (job.dropped != 0 && at > job.dropped) return 1'b0;
    return 1'b1;
  endfunction

  int order_port_errors;

  function automatic void order_fail(string what);
    if (order_port_errors < 8) $display("[%0d] ERROR %s", cycle, what);
    order_port_errors++;
    check_errors++;
  endfunction

  // First read of a job's burst since it was posted, 0 when none
  function automatic longint unsigned load_start(wk_top_job job);
    foreach (ar_events[i]) begin
      if (ar_events[i].cycle >= job.posted_cycle && burst_touches(
              ar_events[i].addr, ar_events[i].len, job.in_addr, job.in_addr + addr_t'(job.e)
          ))
        return ar_events[i].cycle;
    end
    return 0;
  endfunction

  // A record burst belongs to a younger job of the process when that job began its load after
  // this one and before the burst. A job loads only once the record writes of the older jobs
  // of its process have their responses, so none of theirs can follow its load.
  function automatic bit younger_record_write(wk_top_job job, longint unsigned at);
    longint unsigned own = load_start(job);
    foreach (harq_posted[i]) begin
      longint unsigned start;
      if (harq_posted[i] == job || harq_posted[i].rec_addr != job.rec_addr) continue;
      start = load_start(harq_posted[i]);
      if (start != 0 && start > own && start <= at) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A record other than TIMEOUT is issued only after every write burst of its job has its B
  // response: the decoded or encoded output, and the record write-back of a job with HARQ set.
  // The soft output has its own check.
  function automatic void check_writes_answered(wk_top_job job, longint unsigned aw_cycle,
                                                logic [31:0] word0);
    longint out_lo = longint'(job.out_addr);
    longint rec_lo = longint'(job.rec_addr);
    if (word0[7:0] == StatusTimeout) return;
    for (int i = wr_seen.size() - 1; i >= 0; i--) begin
      string what;
      if (wr_seen[i].aw_cycle < job.posted_cycle) break;
      if (wr_seen[i].aw_cycle >= aw_cycle || wr_seen[i].id <= CplIdLast) continue;
      if (wr_seen[i].b_cycle != 0 && wr_seen[i].b_cycle < aw_cycle) continue;
      if (job.out_bytes > 0 && burst_reaches(
              wr_seen[i].addr, wr_seen[i].len, out_lo, out_lo + longint'(job.out_bytes)
          )) begin
        what = job.opcode == OpEncode ? "encoded-output" : "decoded-output";
      end else if (job.harq && job.rec_bytes > 0 && burst_reaches(
                     wr_seen[i].addr, wr_seen[i].len, rec_lo, rec_lo + longint'(job.rec_bytes)
                 ) && !younger_record_write(job, wr_seen[i].aw_cycle)) begin
        what = "record write-back";
      end else begin
        continue;
      end
      order_fail($sformatf(
                 "%s: record (status %0d, detail %0d) issued at %0d before the B response of its %s burst at 0x%012h (ID %0d, address taken at %0d, %s)",
                 job.name(),
                 word0[7:0],
                 word0[23:16],
                 aw_cycle,
                 what,
                 wr_seen[i].addr,
                 wr_seen[i].id,
                 wr_seen[i].aw_cycle,
                 wr_seen[i].b_cycle == 0 ? "no response yet" :
                     $sformatf("response at %0d", wr_seen[i].b_cycle)
                 ));
    end
  endfunction

  // Called with every beat of a completion write. When the line is the slot of a posted job,
  // the write bursts that the job issued must all have their responses before the record's
  // address is valid, except for a TIMEOUT record, which does not wait for them. For an export
  // job, one that decoded must by then have had its E bytes written, and one that never
  // decoded writes none.
  function automatic void record_issued(addr_t line_addr, longint unsigned aw_cycle,
                                        longint unsigned accepted, logic [31:0] word0);
    wk_top_job job = null;
    logic [7:0] status = word0[7:0];
    logic [7:0] half_iters = word0[31:24];
    bit decoded = status == StatusOk || status == StatusCrcFail;
    bit written[];
    int bursts = 0;
    int missing = 0;
    int first_missing = -1;
    int found = -1;
    foreach (cpl_waiting[i]) begin
      if (found < 0 && (cpl_waiting[i].cpl_addr >> 5) == line_addr) found = i;
    end
    if (found < 0) return;
    job = cpl_waiting[found];
    cpl_waiting.delete(found);
    job.record_aw = aw_cycle;
    job.record_accepted = accepted;
    check_writes_answered(job, aw_cycle, word0);
    if (!job.soft_watched) return;
    if (decoded) written = new[job.e];

    foreach (wr_log[i]) begin
      if (!soft_id(wr_log[i].id) || wr_log[i].aw_cycle >= aw_cycle || !soft_burst_of(job, i))
        continue;
      bursts++;
      if (status != StatusTimeout && (wr_log[i].b_cycle == 0 || wr_log[i].b_cycle >= aw_cycle))
      begin
        soft_fail($sformatf(
                  "%s: record (status %0d) issued at %0d before the response of its soft-output burst at 0x%012h",
                  job.name(),
                  status,
                  aw_cycle,
                  wr_log[i].addr
                  ));
      end else if (decoded && wr_log[i].first >= 0) begin
        for (longint a = wr_log[i].first; a <= wr_log[i].last; a++) begin
          longint j = a - longint'(job.soft_addr);
          if (j >= 0 && j < longint'(job.e)) written[j] = 1'b1;
        end
      end
    end

    if (decoded) begin
      foreach (written[j]) begin
        if (!written[j]) begin
          if (first_missing < 0) first_missing = j;
          missing++;
        end
      end
      if (missing != 0) begin
        soft_fail($sformatf(
                  "%s: record (status %0d) issued at %0d with %0d of %0d soft-output bytes not written and answered, the first at SOFT_ADDR+%0d (0x%012h)",
                  job.name(),
                  status,
                  aw_cycle,
                  missing,
                  job.e,
                  first_missing,
                  job.soft_addr + addr_t'(first_missing)
                  ));
      end
    end else if (half_iters == 0 && bursts != 0) begin
      soft_fail($sformatf(
                "%s: %0d soft-output bursts of a job that did not decode (status %0d)",
                job.name(),
                bursts,
                status
                ));
    end
  endfunction

  // Called once a logged burst has all its data. A burst on the soft-output IDs writes one run
  // of bytes inside the buffer of an export job whose record was not issued yet and that no
  // reset dropped before it. No other ID writes into a soft-output buffer.
  function automatic void soft_burst_done(int index);
    wr_burst_t burst;
    wk_top_job owner = null;
    wk_top_job closed = null;
    wk_top_job reached = null;
    wr_log[index].data_done = 1'b1;
    burst = wr_log[index];
    if (burst.first < 0) return;
    foreach (soft_jobs[i]) begin
      longint lo = longint'(soft_jobs[i].soft_addr);
      longint hi = lo + longint'(soft_jobs[i].e);
      if (burst.last < lo || burst.first >= hi) continue;
      reached = soft_jobs[i];
      if (burst.first < lo || burst.last >= hi) continue;
      if (soft_open_at(soft_jobs[i], burst.aw_cycle)) owner = soft_jobs[i];
      else closed = soft_jobs[i];
    end
    if (!soft_id(burst.id)) begin
      if (reached != null) begin
        soft_fail($sformatf(
                  "write on ID %0d at 0x%012h (bytes 0x%012h to 0x%012h) reaches into the soft output of %s",
                  burst.id,
                  burst.addr,
                  burst.first,
                  burst.last,
                  reached.name()
                  ));
      end
      return;
    end
    if (burst.bytes != int'(burst.last - burst.first + 1)) begin
      soft_fail($sformatf(
                "soft-output burst on ID %0d at 0x%012h strobes %0d bytes between 0x%012h and 0x%012h",
                burst.id,
                burst.addr,
                burst.bytes,
                burst.first,
                burst.last
                ));
    end
    if (owner != null) return;
    if (closed != null && closed.record_aw != 0 && burst.aw_cycle >= closed.record_aw) begin
      soft_fail($sformatf(
                "%s: soft-output burst on ID %0d at 0x%012h issued at %0d, after its record at %0d",
                closed.name(),
                burst.id,
                burst.addr,
                burst.aw_cycle,
                closed.record_aw
                ));
    end else if (closed != null) begin
      soft_fail($sformatf(
                "%s: soft-output burst on ID %0d at 0x%012h issued at %0d, after the reset that dropped the job at %0d",
                closed.name(),
                burst.id,
                burst.addr,
                burst.aw_cycle,
                closed.dropped
                ));
    end else if (reached != null) begin
      soft_fail($sformatf(
                "soft-output burst on ID %0d at 0x%012h writes bytes 0x%012h to 0x%012h, past the soft output of %s",
                burst.id,
                burst.addr,
                burst.first,
                burst.last,
                reached.name()
                ));
    end else begin
      soft_fail($sformatf(
                "soft-output burst on ID %0d at 0x%012h (bytes 0x%012h to 0x%012h) outside every export job's soft output",
                burst.id,
                burst.addr,
                burst.first,
                burst.last
                ));
    end
  endfunction

  // Records that a test writes into memory before a job reads them
  typedef enum int {
    RecNone = 0,
    RecValid = 1,
    RecBadCrc = 2,
    RecStale = 3,
    RecWrongPid = 4,
    RecWrongK = 5,
    RecWrongNdi = 6,
    RecBadMagic = 7,
    RecOtherCode = 8,
    RecCodeFlag = 9
  } rec_kind_e;

  // A HARQ packet: its payload and process, and the record that the model expects in memory
  // (empty when the testbench reads it from memory instead)
  class wk_top_packet;
    int k;
    bit code;
    logic [7:0] pid;
    bit ndi;
    logic [15:0] seq;
    logic [7:0] payload[];
    logic [7:0] record[];
  endclass

  // Allowed byte ranges for writes of the block
  longint unsigned allow_lo[$];
  longint unsigned allow_hi[$];

  // Takes [lo, lo + bytes), which may end exactly at 2^48
  function automatic void allow(addr_t lo, int bytes);
    allow_lo.push_back(longint'(lo));
    allow_hi.push_back(longint'(lo) + longint'(bytes));
  endfunction

  // Counts bytes written outside every allowed range and prints the first few
  function automatic int stray_writes();
    int stray = 0;
    foreach (mem_written[line_addr]) begin
      for (int b = 0; b < BeatBytes; b++) begin
        if (mem_written[line_addr][b]) begin
          addr_t addr = (line_addr << 5) + addr_t'(b);
          bit allowed = 1'b0;
          foreach (allow_lo[i])
          if (longint'(addr) >= allow_lo[i] && longint'(addr) < allow_hi[i]) allowed = 1'b1;
          if (!allowed) begin
            if (stray < 4) $display("[%0d] ERROR stray write at 0x%012h", cycle, addr);
            stray++;
          end
        end
      end
    end
    return stray;
  endfunction

endpackage
