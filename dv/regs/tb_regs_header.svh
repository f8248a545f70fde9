// Register header check, included inside tb_regs

// Header constants from wk_regs_header.c
import "DPI-C" function int wk_header_count();
import "DPI-C" function string wk_header_name(input int index);
import "DPI-C" function longint wk_header_value(input int index);
import "DPI-C" function int wk_header_queue_page(input int queue_number);
import "DPI-C" function int wk_header_qreg(
  input int queue_number,
  input int offset
);
import "DPI-C" function int wk_header_ncb(input int k);
import "DPI-C" function int wk_header_ncb_db(input int k);
import "DPI-C" function int wk_header_ncb_code(
  input int double_binary,
  input int k
);
import "DPI-C" function int wk_header_desc_bytes();
import "DPI-C" function int wk_header_cpl_bytes();

// Register map of the interface specification, under the header's names. Fields of the
// descriptor and the completion record also note their word.
localparam int MapQueues = 4;
localparam int MapKMax = 8192;
localparam int MapMajor = 1;
localparam int MapMinor = 3;

longint map_value[string];
int map_word[string];

function automatic longint map_mask(input int msb, input int lsb);
  return ((longint'(1) << (msb - lsb + 1)) - 1) << lsb;
endfunction

function automatic void map_field(input string name, input int msb, input int lsb);
  map_value[{name, "_SHIFT"}] = lsb;
  map_value[{name, "_MASK"}]  = map_mask(msb, lsb);
endfunction

function automatic void map_bit(input string name, input int position);
  map_value[name] = longint'(1) << position;
endfunction

function automatic void map_word_field(input string name, input int word, input int msb,
                                       input int lsb);
  map_field(name, msb, lsb);
  map_word[{name, "_SHIFT"}] = word;
  map_word[{name, "_MASK"}]  = word;
endfunction

function automatic void map_word_bit(input string name, input int word, input int position);
  map_bit(name, position);
  map_word[name] = word;
endfunction

function automatic longint map_version(input int major, input int minor);
  return (longint'(major) << 4) | longint'(minor);
endfunction

function automatic longint map_caps(input int decoders);
  return longint'(decoders) | (longint'(MapQueues) << 8) | (longint'(1) << 12)
      | (longint'(1) << 13) | (longint'(MapKMax / 64) << 16)
      | (map_version(MapMajor, MapMinor) << 24);
endfunction

function automatic void fill_map();
  // Global registers
  map_value["WK_REG_ID"] = 'h000;
  map_value["WK_REG_CAPS"] = 'h004;
  map_value["WK_REG_CTRL"] = 'h008;
  map_value["WK_REG_STATUS"] = 'h00C;
  map_value["WK_REG_WDOG_LIMIT"] = 'h010;
  map_value["WK_REG_SB_BASE_LO"] = 'h014;
  map_value["WK_REG_SB_BASE_HI"] = 'h018;
  map_value["WK_REG_SB_STRIDE"] = 'h01C;
  map_value["WK_REG_TBL_INDEX"] = 'h020;
  map_value["WK_REG_TBL_P"] = 'h024;
  map_value["WK_REG_TBL_Q01"] = 'h028;
  map_value["WK_REG_TBL_Q23"] = 'h02C;
  map_value["WK_REG_TBL_COMMIT"] = 'h030;
  map_value["WK_REG_TBL_RD_P"] = 'h034;
  map_value["WK_REG_TBL_RD_Q01"] = 'h038;
  map_value["WK_REG_TBL_RD_Q23"] = 'h03C;
  map_value["WK_REG_WR_DRAIN"] = 'h040;
  map_value["WK_ID_VALUE"] = 'h5746_4543;

  // CAPS
  map_field("WK_CAPS_DECODERS", 7, 0);
  map_field("WK_CAPS_QUEUES", 11, 8);
  map_bit("WK_CAPS_LOG_MAP", 12);
  map_bit("WK_CAPS_SOFT_OUT", 13);
  map_field("WK_CAPS_KMAX64", 23, 16);
  map_field("WK_CAPS_VERSION", 31, 24);
  map_field("WK_CAPS_MINOR", 27, 24);
  map_field("WK_CAPS_MAJOR", 31, 28);
  map_value["WK_CAPS_VERSION_1_1"] = map_version(1, 1);
  map_value["WK_CAPS_VERSION_1_2"] = map_version(1, 2);
  map_value["WK_CAPS_VERSION_1_3"] = map_version(1, 3);
  map_value["WK_CAPS_FULL"] = map_caps(8);
  map_value["WK_CAPS_TWO_DECODERS"] = map_caps(2);

  // Global fields
  map_bit("WK_CTRL_ENABLE", 0);
  map_bit("WK_STATUS_IDLE", 0);
  map_bit("WK_STATUS_TBL_BUSY", 1);
  map_value["WK_STATUS_RESET"] = 'h1;
  map_value["WK_WDOG_LIMIT_MASK"] = map_mask(15, 0);
  map_value["WK_WDOG_LIMIT_RESET"] = 2000;
  map_value["WK_SB_BASE_HI_MASK"] = map_mask(15, 0);
  map_value["WK_SB_ALIGN"] = 32;
  map_value["WK_SB_STRIDE_MIN"] = 32768;
  map_value["WK_TBL_INDEX_MASK"] = map_mask(6, 0);
  map_value["WK_TBL_INDEX_BANK_SHIFT"] = 7;
  map_bit("WK_TBL_INDEX_BANK", 7);
  map_value["WK_TBL_BANK_BINARY"] = 0;
  map_value["WK_TBL_BANK_DB"] = 1;
  map_value["WK_TBL_ENTRIES"] = 128;
  map_value["WK_TBL_FIELD_MASK"] = map_mask(12, 0);
  map_value["WK_TBL_LO_SHIFT"] = 0;
  map_value["WK_TBL_HI_SHIFT"] = 16;
  map_bit("WK_TBL_COMMIT_START", 0);
  map_bit("WK_TBL_COMMIT_BUSY", 0);
  map_bit("WK_TBL_COMMIT_OK", 1);
  map_bit("WK_TBL_COMMIT_CF", 2);
  map_bit("WK_TBL_RD_P_OK", 16);
  map_bit("WK_TBL_RD_P_CF", 17);
  map_value["WK_WR_DRAIN_MASK"] = map_mask(3, 0);

  // Queue registers, offsets within the page
  map_value["WK_NUM_QUEUES"] = MapQueues;
  map_value["WK_QR_DQ_BASE_LO"] = 'h00;
  map_value["WK_QR_DQ_BASE_HI"] = 'h04;
  map_value["WK_QR_DQ_SIZE"] = 'h08;
  map_value["WK_QR_DQ_HEAD"] = 'h0C;
  map_value["WK_QR_DQ_TAIL"] = 'h10;
  map_value["WK_QR_CQ_BASE_LO"] = 'h14;
  map_value["WK_QR_CQ_BASE_HI"] = 'h18;
  map_value["WK_QR_CQ_SIZE"] = 'h1C;
  map_value["WK_QR_CQ_PROD"] = 'h20;
  map_value["WK_QR_CQ_CONS"] = 'h24;
  map_value["WK_QR_PRIO"] = 'h28;
  map_value["WK_QR_COAL_COUNT"] = 'h2C;
  map_value["WK_QR_COAL_TIMER"] = 'h30;
  map_value["WK_QR_CTRL"] = 'h34;
  map_value["WK_QR_STATUS"] = 'h38;
  map_value["WK_QR_INT_CAUSE"] = 'h3C;
  map_value["WK_QR_INT_MASK"] = 'h40;

  // Queue fields
  map_value["WK_RING_BASE_HI_MASK"] = map_mask(15, 0);
  map_value["WK_DQ_ALIGN"] = 64;
  map_value["WK_CQ_ALIGN"] = 32;
  map_value["WK_RING_SIZE_MASK"] = map_mask(12, 0);
  map_value["WK_RING_INDEX_MASK"] = map_mask(11, 0);
  map_value["WK_RING_SIZE_MIN"] = 2;
  map_value["WK_RING_SIZE_MAX"] = 4096;
  map_bit("WK_PRIO_STRICT", 0);
  map_field("WK_PRIO_WEIGHT", 15, 8);
  map_value["WK_PRIO_RESET"] = 'h100;
  map_value["WK_COAL_COUNT_MASK"] = map_mask(15, 0);
  map_value["WK_COAL_COUNT_RESET"] = 1;
  map_value["WK_COAL_TIMER_MASK"] = map_mask(23, 0);
  map_bit("WK_QCTRL_ENABLE", 0);
  map_bit("WK_QCTRL_RESET", 1);
  map_bit("WK_QSTATUS_ACTIVE", 0);
  map_bit("WK_QSTATUS_ERROR", 1);
  map_bit("WK_QSTATUS_RESET_DONE", 2);
  map_bit("WK_QSTATUS_RESET_BUSY", 3);
  map_field("WK_QSTATUS_INFLIGHT", 15, 8);
  map_bit("WK_INT_COUNT", 0);
  map_bit("WK_INT_TIMER", 1);
  map_bit("WK_INT_ERROR", 2);
  map_bit("WK_INT_RESET_DONE", 3);
  map_value["WK_INT_ALL"] = map_mask(3, 0);
  map_value["WK_INT_MASK_RESET"] = 'hF;

  // Descriptor
  map_value["WK_DESC_BYTES"] = 64;
  map_word_field("WK_DESC_OPCODE", 0, 7, 0);
  map_word_bit("WK_DESC_COMBINE", 0, 8);
  map_word_bit("WK_DESC_HARQ", 0, 9);
  map_word_bit("WK_DESC_NDI", 0, 10);
  map_word_bit("WK_DESC_EARLY_TERM", 0, 11);
  map_word_bit("WK_DESC_CODE", 0, 12);
  map_word_bit("WK_DESC_LOG_MAP", 0, 13);
  map_word_bit("WK_DESC_EXPORT", 0, 14);
  map_word_field("WK_DESC_MAX_ITER", 0, 20, 16);
  map_word_field("WK_DESC_RV", 0, 27, 24);
  map_word_field("WK_DESC_K", 1, 13, 0);
  map_word_field("WK_DESC_TAG", 1, 31, 16);
  map_word_field("WK_DESC_E", 2, 14, 0);
  map_word_field("WK_DESC_PID", 3, 7, 0);
  map_word_field("WK_DESC_SEQ", 3, 31, 16);
  map_value["WK_DESC_IN_ADDR_LO"] = 4;
  map_value["WK_DESC_IN_ADDR_HI"] = 5;
  map_value["WK_DESC_OUT_ADDR_LO"] = 6;
  map_value["WK_DESC_OUT_ADDR_HI"] = 7;
  map_value["WK_DESC_ADDR_HI_MASK"] = map_mask(15, 0);
  map_value["WK_DESC_SOFT_ADDR_LO"] = 8;
  map_value["WK_DESC_SOFT_ADDR_HI"] = 9;
  map_value["WK_OP_DECODE"] = 1;
  map_value["WK_OP_ENCODE"] = 2;
  map_value["WK_K_MIN"] = 256;
  map_value["WK_K_MAX"] = MapKMax;
  map_value["WK_K_STEP"] = 64;
  map_value["WK_K_NO_CIRCULATION"] = 448;
  map_value["WK_MAX_ITER_MAX"] = 16;
  map_value["WK_RV_MAX"] = 3;
  map_value["WK_NUM_PROCESSES"] = 256;

  // Completion record
  map_value["WK_CPL_BYTES"] = 32;
  map_word_field("WK_CPL_STATUS", 0, 7, 0);
  map_word_field("WK_CPL_FLAGS", 0, 15, 8);
  map_word_field("WK_CPL_DETAIL", 0, 23, 16);
  map_word_field("WK_CPL_HALF_ITERS", 0, 31, 24);
  map_word_field("WK_CPL_TAG", 1, 15, 0);
  map_word_field("WK_CPL_INDEX", 1, 27, 16);
  map_word_field("WK_CPL_CRC_REM", 2, 23, 0);
  map_bit("WK_FLAG_SB_DISCARDED", 0);
  map_bit("WK_FLAG_IL_CONFLICT", 1);
  map_bit("WK_FLAG_CRC_PASS", 2);
  map_bit("WK_FLAG_WRITES_PENDING", 3);

  // Status codes
  map_value["WK_STATUS_OK"] = 0;
  map_value["WK_STATUS_CRC_FAIL"] = 1;
  map_value["WK_STATUS_DESC_INVALID"] = 2;
  map_value["WK_STATUS_TABLE_INVALID"] = 3;
  map_value["WK_STATUS_DMA_READ_ERROR"] = 4;
  map_value["WK_STATUS_DMA_WRITE_ERROR"] = 5;
  map_value["WK_STATUS_TIMEOUT"] = 6;

  // Field codes of DESC_INVALID
  map_value["WK_FIELD_OPCODE"] = 1;
  map_value["WK_FIELD_K"] = 2;
  map_value["WK_FIELD_E"] = 3;
  map_value["WK_FIELD_RV"] = 4;
  map_value["WK_FIELD_MAX_ITER"] = 5;
  map_value["WK_FIELD_HARQ"] = 6;
  map_value["WK_FIELD_RESERVED"] = 7;
  map_value["WK_FIELD_ADDRESS"] = 8;
  map_value["WK_FIELD_CIRCULATION"] = 9;
  map_value["WK_FIELD_LOG_MAP"] = 10;
  map_value["WK_FIELD_EXPORT"] = 11;

  // Phases
  map_value["WK_PHASE_DESC_READ"] = 1;
  map_value["WK_PHASE_RECORD_READ"] = 2;
  map_value["WK_PHASE_LLR_READ"] = 3;
  map_value["WK_PHASE_PAYLOAD_READ"] = 4;
  map_value["WK_PHASE_DECODED_OUTPUT"] = 5;
  map_value["WK_PHASE_RECORD_WRITE"] = 6;
  map_value["WK_PHASE_ENCODED_OUTPUT"] = 7;
  map_value["WK_PHASE_DECODE"] = 8;
  map_value["WK_PHASE_ENCODE"] = 9;
  map_value["WK_PHASE_SOFT_OUTPUT"] = 10;

  // HARQ record header
  map_value["WK_SB_HEADER_BYTES"] = 32;
  map_value["WK_SB_MAGIC"] = 'h3142_5357;
  map_value["WK_SB_OFF_MAGIC"] = 0;
  map_value["WK_SB_OFF_PID"] = 4;
  map_value["WK_SB_OFF_FLAGS"] = 5;
  map_value["WK_SB_OFF_K"] = 6;
  map_value["WK_SB_OFF_SEQ"] = 8;
  map_value["WK_SB_OFF_CRC32"] = 28;
  map_bit("WK_SB_FLAG_NDI", 0);
  map_bit("WK_SB_FLAG_CODE", 1);
endfunction

// Header macros left out of the comparison, with the reason
string not_compared[string];

function automatic void fill_not_compared();
  not_compared["WK_FEC_REGS_H"] = "include guard";
endfunction

// Function-like macros, compared by evaluation in t_header
string evaluated_macros[$] = '{
    "WK_QUEUE_PAGE",
    "WK_QREG",
    "WK_SB_NCB",
    "WK_SB_NCB_DB",
    "WK_SB_NCB_CODE"
};

// Header text: every #define name, whether it takes arguments, and the word comment
// ("/* Word 1 */") that it sits under, if any
string header_path = "sw/include/wk_fec_regs.h";
string header_names[$];
bit header_defined[string];
bit header_function[string];
int header_word[string];

function automatic bit all_digits(input string text);
  if (text.len() == 0) return 0;
  for (int i = 0; i < text.len(); i++) begin
    if (text[i] < "0" || text[i] > "9") return 0;
  end
  return 1;
endfunction

function automatic bit starts_with(input string text, input string head);
  return text.len() >= head.len() && text.substr(0, head.len() - 1) == head;
endfunction

function automatic bit is_word_comment(input string text);
  string tail;
  if (!starts_with(text, "/* Word ") || text.len() < 12) return 0;
  tail = text.substr(text.len() - 3, text.len() - 1);
  return tail == " */" && all_digits(text.substr(8, text.len() - 4));
endfunction

function automatic bit read_header();
  int fd;
  int word = -1;
  string line;
  fd = $fopen(header_path, "r");
  if (fd == 0) return 0;
  forever begin
    int length;
    length = $fgets(line, fd);
    if (length == 0) break;
    while (line.len() != 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r")) begin
      line = line.substr(0, line.len() - 2);
    end

    // Word comments of the descriptor and completion record
    if (is_word_comment(line)) begin
      word = line.substr(8, line.len() - 4).atoi();
    end else if (starts_with(line, "/*")) begin
      word = -1;
    end else if (starts_with(line, "#define ")) begin
      string name;
      int stop;
      stop = 8;
      while (stop < line.len() && line[stop] != " " && line[stop] != "(") stop++;
      name = line.substr(8, stop - 1);
      header_names.push_back(name);
      header_defined[name] = 1;
      if (stop < line.len() && line[stop] == "(") header_function[name] = 1;
      if (word >= 0) header_word[name] = word;
    end
  end
  $fclose(fd);
  return 1;
endfunction

// Header constants by name
longint header_value[string];

function automatic longint header_constant(input string name);
  if (header_value.exists(name)) return header_value[name];
  errors++;
  $display("  error at cycle %0d: %s is not in the header", cycle, name);
  return 0;
endfunction

// A CAPS field through the header's mask and shift
function automatic longint caps_field(input logic [31:0] caps, input string field);
  longint mask = header_constant({"WK_CAPS_", field, "_MASK"});
  longint shift = header_constant({"WK_CAPS_", field, "_SHIFT"});
  return (longint'(caps) & mask) >> shift;
endfunction

// The header against the register map, then accesses to the register block at the
// header's offsets
task automatic t_header();
  int e = errors;
  int compared = 0;
  int words = 0;
  int skipped = 0;
  int ks[4] = '{256, 448, 1024, 8192};
  logic [31:0] data;
  logic [31:0] caps_build;
  logic [15:0] addr;
  logic [31:0] prio;

  void'($value$plusargs("regs_header=%s", header_path));
  fill_map();
  fill_not_compared();
  check(read_header(), $sformatf("header %s opened", header_path));
  check(header_names.size() != 0, "header holds #define lines");
  for (int i = 0; i < wk_header_count(); i++) header_value[wk_header_name(i)] = wk_header_value(i);

  // Every #define is exported, evaluated or listed as not compared
  foreach (header_names[i]) begin
    string name = header_names[i];
    if (not_compared.exists(name)) begin
      skipped++;
      $display("  header: %s not compared (%s)", name, not_compared[name]);
    end else if (header_function.exists(name)) begin
      int found[$] = evaluated_macros.find_index(item) with (item == name);
      check(found.size() != 0, $sformatf("function-like %s is evaluated by the bench", name));
    end else begin
      check(header_value.exists(name), $sformatf("%s is exported by wk_regs_header.c", name));
    end
  end
  foreach (evaluated_macros[i]) begin
    check(header_function.exists(evaluated_macros[i]), $sformatf(
          "function-like %s in the header", evaluated_macros[i]));
  end

  // Values
  foreach (header_value[name]) begin
    check(header_defined.exists(name), $sformatf("exported %s is a #define of the header", name));
    if (!map_value.exists(name)) begin
      check(0, $sformatf("%s has no entry in the bench's register map", name));
    end else begin
      check_eq(header_value[name], map_value[name], name);
      compared++;
    end
  end
  foreach (map_value[name]) begin
    check(header_value.exists(name), $sformatf("register map entry %s in the header", name));
  end

  // Words of the descriptor and completion fields
  foreach (map_word[name]) begin
    check(header_word.exists(name), $sformatf("%s under a word comment of the header", name));
    if (header_word.exists(name)) check_eq(header_word[name], map_word[name], {name, " word"});
    words++;
  end

  // Function-like macros and record sizes
  for (int q = 0; q < MapQueues; q++) begin
    check_eq(wk_header_queue_page(q), 'h100 * (q + 1), $sformatf("WK_QUEUE_PAGE(%0d)", q));
    for (int offset = 0; offset <= 'h40; offset += 4) begin
      check_eq(wk_header_qreg(q, offset), 'h100 * (q + 1) + offset, $sformatf(
               "WK_QREG(%0d, 0x%02h)", q, offset));
    end
  end
  foreach (ks[i]) begin
    check_eq(wk_header_ncb(ks[i]), 3 * ks[i] + 12, $sformatf("WK_SB_NCB(%0d)", ks[i]));
    check_eq(wk_header_ncb_db(ks[i]), 3 * ks[i], $sformatf("WK_SB_NCB_DB(%0d)", ks[i]));
    for (int code = 0; code < 2; code++) begin
      check_eq(wk_header_ncb_code(code, ks[i]), 3 * ks[i] + (code == 0 ? 12 : 0), $sformatf(
               "WK_SB_NCB_CODE(%0d, %0d)", code, ks[i]));
    end
  end
  check_eq(wk_header_desc_bytes(), 64, "sizeof(wk_desc_t)");
  check_eq(wk_header_cpl_bytes(), 32, "sizeof(wk_cpl_t)");
  $display("  header: %0d constants, %0d field words and %0d macros compared, %0d not compared",
           compared, words, evaluated_macros.size(), skipped);

  // The other tests address registers through the package's offsets, so those are held
  // against the register map here
  check_eq(RegId, map_value["WK_REG_ID"], "package RegId");
  check_eq(RegCaps, map_value["WK_REG_CAPS"], "package RegCaps");
  check_eq(RegCtrl, map_value["WK_REG_CTRL"], "package RegCtrl");
  check_eq(RegStatus, map_value["WK_REG_STATUS"], "package RegStatus");
  check_eq(RegWdogLimit, map_value["WK_REG_WDOG_LIMIT"], "package RegWdogLimit");
  check_eq(RegSbBaseLo, map_value["WK_REG_SB_BASE_LO"], "package RegSbBaseLo");
  check_eq(RegSbBaseHi, map_value["WK_REG_SB_BASE_HI"], "package RegSbBaseHi");
  check_eq(RegSbStride, map_value["WK_REG_SB_STRIDE"], "package RegSbStride");
  check_eq(RegTblIndex, map_value["WK_REG_TBL_INDEX"], "package RegTblIndex");
  check_eq(RegTblP, map_value["WK_REG_TBL_P"], "package RegTblP");
  check_eq(RegTblQ01, map_value["WK_REG_TBL_Q01"], "package RegTblQ01");
  check_eq(RegTblQ23, map_value["WK_REG_TBL_Q23"], "package RegTblQ23");
  check_eq(RegTblCommit, map_value["WK_REG_TBL_COMMIT"], "package RegTblCommit");
  check_eq(RegTblRdP, map_value["WK_REG_TBL_RD_P"], "package RegTblRdP");
  check_eq(RegTblRdQ01, map_value["WK_REG_TBL_RD_Q01"], "package RegTblRdQ01");
  check_eq(RegTblRdQ23, map_value["WK_REG_TBL_RD_Q23"], "package RegTblRdQ23");
  check_eq(RegWrDrain, map_value["WK_REG_WR_DRAIN"], "package RegWrDrain");
  check_eq(QueuePageBase, 'h100, "package QueuePageBase");
  check_eq(QueuePageStride, 'h100, "package QueuePageStride");
  check_eq(QrDqBaseLo, map_value["WK_QR_DQ_BASE_LO"], "package QrDqBaseLo");
  check_eq(QrDqBaseHi, map_value["WK_QR_DQ_BASE_HI"], "package QrDqBaseHi");
  check_eq(QrDqSize, map_value["WK_QR_DQ_SIZE"], "package QrDqSize");
  check_eq(QrDqHead, map_value["WK_QR_DQ_HEAD"], "package QrDqHead");
  check_eq(QrDqTail, map_value["WK_QR_DQ_TAIL"], "package QrDqTail");
  check_eq(QrCqBaseLo, map_value["WK_QR_CQ_BASE_LO"], "package QrCqBaseLo");
  check_eq(QrCqBaseHi, map_value["WK_QR_CQ_BASE_HI"], "package QrCqBaseHi");
  check_eq(QrCqSize, map_value["WK_QR_CQ_SIZE"], "package QrCqSize");
  check_eq(QrCqProd, map_value["WK_QR_CQ_PROD"], "package QrCqProd");
  check_eq(QrCqCons, map_value["WK_QR_CQ_CONS"], "package QrCqCons");
  check_eq(QrPrio, map_value["WK_QR_PRIO"], "package QrPrio");
  check_eq(QrCoalCount, map_value["WK_QR_COAL_COUNT"], "package QrCoalCount");
  check_eq(QrCoalTimer, map_value["WK_QR_COAL_TIMER"], "package QrCoalTimer");
  check_eq(QrCtrl, map_value["WK_QR_CTRL"], "package QrCtrl");
  check_eq(QrStatus, map_value["WK_QR_STATUS"], "package QrStatus");
  check_eq(QrIntCause, map_value["WK_QR_INT_CAUSE"], "package QrIntCause");
  check_eq(QrIntMask, map_value["WK_QR_INT_MASK"], "package QrIntMask");
  check_eq(BlockId, map_value["WK_ID_VALUE"], "package BlockId");

  // The bench's own CAPS of this build
  check_eq(CapsExpected, map_caps(NumSiso), "CAPS of the bench against the register map");

  // ID and CAPS at the header's offsets
  do_reset();
  rd(16'(header_constant("WK_REG_ID")), data);
  check_eq(data, map_value["WK_ID_VALUE"], "ID read at WK_REG_ID");
  rd(16'(header_constant("WK_REG_CAPS")), data);
  check_eq(data, CapsExpected, "CAPS read at WK_REG_CAPS");
  caps_build = 32'(header_constant(NumSiso == 8 ? "WK_CAPS_FULL" : "WK_CAPS_TWO_DECODERS"));
  check_eq(data, caps_build, "CAPS against the header's value of this build");
  check_eq(caps_field(data, "DECODERS"), NumSiso, "CAPS decoders");
  check_eq(caps_field(data, "QUEUES"), header_constant("WK_NUM_QUEUES"), "CAPS queues");
  check_eq(caps_field(data, "KMAX64"), header_constant("WK_K_MAX") / 64, "CAPS K_MAX/64");
  check_eq(caps_field(data, "VERSION"), header_constant("WK_CAPS_VERSION_1_3"), "CAPS version");
  check_eq(caps_field(data, "MINOR"), MapMinor, "CAPS minor version");
  check_eq(caps_field(data, "MAJOR"), MapMajor, "CAPS major version");
  check((data & header_constant("WK_CAPS_LOG_MAP")) != 0, "CAPS LOG_MAP");
  check((data & header_constant("WK_CAPS_SOFT_OUT")) != 0, "CAPS SOFT_OUT");

  // Queue registers at the header's offsets: reset values, then a write read back at the
  // register map's address
  for (int q = 0; q < MapQueues; q++) begin
    rd(16'(wk_header_qreg(q, int'(header_constant("WK_QR_PRIO")))), data);
    check_eq(data, header_constant("WK_PRIO_RESET"), $sformatf("queue %0d PRIO", q));
    rd(16'(wk_header_qreg(q, int'(header_constant("WK_QR_INT_MASK")))), data);
    check_eq(data, header_constant("WK_INT_MASK_RESET"), $sformatf("queue %0d INT_MASK", q));
  end
  prio = 32'(header_constant("WK_PRIO_STRICT") | (5 << header_constant("WK_PRIO_WEIGHT_SHIFT")));
  wr(16'(wk_header_qreg(3, int'(header_constant("WK_QR_PRIO")))), prio);
  addr = 16'('h100 * (3 + 1) + map_value["WK_QR_PRIO"]);
  expect_reg(addr, 32'h0000_0501);
  finish_test("register header", e);
endtask
