// Global register page: block control, job configuration and interleaver table staging. A
// table commit copies the staged entry, pulses the commit to the table and waits for its
// validation. The result bits of the last commit are then read back through the table's
// read-back port, which we borrow from TBL_INDEX for one cycle. TBL_INDEX.BANK selects the
// bank of the commit and of the read-back, binary or double-binary.
module wk_regs_global
  import wk_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n,

    // Register access, offsets within the page
    input  logic                        wr_sel,
    input  logic [                 7:0] wr_offset,
    input  logic [AxiLiteDataWidth-1:0] wr_data,
    input  logic [AxiLiteDataWidth-1:0] wr_mask,
    input  logic [                 7:0] rd_offset,
    output logic [AxiLiteDataWidth-1:0] rd_data,
    output logic                        rd_hold,

    input  logic                    idle,
    input  logic [AbandonWidth-1:0] wr_abandoned,
    output cfg_t                    cfg,

    wk_tbl_if.regs tbl
);
  localparam int Version = 'h13;  // release 1.3, major and minor version in one nibble each
  localparam logic CapsLogMap = 1'b1;
  localparam logic CapsSoftOut = 1'b1;
  localparam logic [31:0] Caps = {
    8'(Version), 8'(KMax / 64), 2'b00, CapsSoftOut, CapsLogMap, 4'(NumQueues), 8'(NumSiso)
  };
  localparam int SbLowBits = 5;
  localparam int TblBankBit = 7;

  typedef enum logic [2:0] {
    CommitIdle,
    CommitIssue,
    CommitWait,
    CommitSettle,
    CommitCapture
  } commit_state_e;

  logic enable;
  logic [WdogWidth-1:0] wdog_limit;
  logic [31:0] sb_base_lo;
  logic [15:0] sb_base_hi;
  logic [31:0] sb_stride;
  logic [TableIndexWidth-1:0] tbl_index;
  logic tbl_bank;
  il_entry_t staged;
  logic [AbandonWidth-1:0] drain_count;

  commit_state_e commit_state;
  logic [TableIndexWidth-1:0] commit_index;
  logic commit_bank;
  il_entry_t commit_entry;
  logic last_ok;
  logic last_cf;
  logic commit_busy;
  logic readback_stale;

  logic commit_write;
  logic index_write;

  logic [AxiLiteDataWidth-1:0] wr_old;
  logic [AxiLiteDataWidth-1:0] wr_word;

  assign commit_busy = (commit_state != CommitIdle);
  assign commit_write = wr_sel && (wr_offset == RegTblCommit[7:0]) && wr_data[0] && wr_mask[0]
      && !commit_busy;
  assign index_write = wr_sel && (wr_offset == RegTblIndex[7:0]);

  // Configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      wdog_limit <= WdogWidth'(WdogLimitReset);
      sb_base_lo <= '0;
      sb_base_hi <= '0;
      sb_stride <= '0;
      tbl_index <= '0;
      tbl_bank <= 1'b0;
      staged <= '0;
    end else if (wr_sel) begin
      case (wr_offset)
        RegCtrl[7:0]: enable <= wr_word[0];
        RegWdogLimit[7:0]: wdog_limit <= wr_word[WdogWidth-1:0];
        RegSbBaseLo[7:0]: sb_base_lo <= wr_word;
        RegSbBaseHi[7:0]: sb_base_hi <= wr_word[15:0];
        RegSbStride[7:0]: sb_stride <= wr_word;
        RegTblIndex[7:0]: begin
          tbl_index <= wr_word[TableIndexWidth-1:0];
          tbl_bank  <= wr_word[TblBankBit];
        end
        RegTblP[7:0]: staged.p <= wr_word[IlWidth-1:0];
        RegTblQ01[7:0]: begin
          staged.q[0] <= wr_word[IlWidth-1:0];
          staged.q[1] <= wr_word[16+:IlWidth];
        end
        RegTblQ23[7:0]: begin
          staged.q[2] <= wr_word[IlWidth-1:0];
          staged.q[3] <= wr_word[16+:IlWidth];
        end
        default: ;
      endcase
    end
  end

  // Configuration out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= '0;
      drain_count <= '0;
    end else begin
      cfg.enable <= enable;
      cfg.wdog_limit <= wdog_limit;
      cfg.sb_base <= {sb_base_hi, sb_base_lo[31:SbLowBits], SbLowBits'(0)};
      cfg.sb_stride <= {sb_stride[31:SbLowBits], SbLowBits'(0)};
      drain_count <= wr_abandoned;
    end
  end

  // Table commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_state <= CommitIdle;
      commit_index <= '0;
      commit_bank <= 1'b0;
      last_ok <= 1'b0;
      last_cf <= 1'b0;
    end else begin
      case (commit_state)
        CommitIdle: begin
          if (commit_write) begin
            commit_state <= CommitIssue;
            commit_index <= tbl_index;
            commit_bank <= tbl_bank;
          end
        end
        CommitIssue: commit_state <= CommitWait;
        CommitWait: begin
          if (!tbl.commit_busy) begin
            commit_state <= CommitSettle;
          end
        end
        CommitSettle: commit_state <= CommitCapture;
        CommitCapture: begin
          commit_state <= CommitIdle;
          last_ok <= tbl.rb_ok;
          last_cf <= tbl.rb_cf;
        end
        default: commit_state <= CommitIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (commit_write) begin
      commit_entry <= staged;
    end
  end

  assign tbl.commit_valid = rst_n && (commit_state == CommitIssue);
  assign tbl.commit_index = commit_index;
  assign tbl.commit_bank = commit_bank;
  assign tbl.commit_entry = commit_entry;
  assign tbl.rb_index = (commit_state == CommitSettle) ? commit_index : tbl_index;
  assign tbl.rb_bank = (commit_state == CommitSettle) ? commit_bank : tbl_bank;

  // Read-back data lags rb_index by one cycle, so a read of it waits out the
  // cycle after TBL_INDEX (entry or BANK) changes or after the commit has borrowed the port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      readback_stale <= 1'b0;
    end else begin
      readback_stale <= index_write || (commit_state == CommitSettle);
    end
  end

  assign rd_hold = readback_stale && ((rd_offset == RegTblRdP[7:0])
      || (rd_offset == RegTblRdQ01[7:0]) || (rd_offset == RegTblRdQ23[7:0]));

  // Register words, shared by the read mux and the write merge
  function automatic logic [AxiLiteDataWidth-1:0] page_word(input logic [7:0] offset);
    logic [AxiLiteDataWidth-1:0] word;
    word = '0;
    case (offset)
      RegId[7:0]: word = BlockId;
      RegCaps[7:0]: word = Caps;
      RegCtrl[7:0]: word[0] = enable;
      RegStatus[7:0]: word[1:0] = {commit_busy, idle};
      RegWdogLimit[7:0]: word[WdogWidth-1:0] = wdog_limit;
      RegSbBaseLo[7:0]: word = sb_base_lo;
      RegSbBaseHi[7:0]: word[15:0] = sb_base_hi;
      RegSbStride[7:0]: word = sb_stride;
      RegTblIndex[7:0]: begin
        word[TableIndexWidth-1:0] = tbl_index;
        word[TblBankBit] = tbl_bank;
      end
      RegTblP[7:0]: word[IlWidth-1:0] = staged.p;
      RegTblQ01[7:0]: begin
        word[IlWidth-1:0] = staged.q[0];
        word[16+:IlWidth] = staged.q[1];
      end
      RegTblQ23[7:0]: begin
        word[IlWidth-1:0] = staged.q[2];
        word[16+:IlWidth] = staged.q[3];
      end
      RegTblCommit[7:0]: word[2:0] = {last_cf, last_ok, commit_busy};
      RegTblRdP[7:0]: begin
        word[IlWidth-1:0] = tbl.rb_entry.p;
        word[16] = tbl.rb_ok;
        word[17] = tbl.rb_cf;
      end
      RegTblRdQ01[7:0]: begin
        word[IlWidth-1:0] = tbl.rb_entry.q[0];
        word[16+:IlWidth] = tbl.rb_entry.q[1];
      end
      RegTblRdQ23[7:0]: begin
        word[IlWidth-1:0] = tbl.rb_entry.q[2];
        word[16+:IlWidth] = tbl.rb_entry.q[3];
      end
      RegWrDrain[7:0]: word[AbandonWidth-1:0] = drain_count;
      default: ;
    endcase
    return word;
  endfunction

  always_comb begin
    rd_data = page_word(rd_offset);
    wr_old  = page_word(wr_offset);
  end

  assign wr_word = (wr_old & ~wr_mask) | (wr_data & wr_mask);
endmodule
