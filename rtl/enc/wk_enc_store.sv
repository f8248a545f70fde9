// Stores of both payload buffers. The block bits sit in eight one-bit banks by
// position mod 8 for the interleaved read. The three streams sit in words of
// eight sub-block rows, even and odd row groups apart, for the column read of
// rate matching. The buffer number is the top address bit of every store.
module wk_enc_store
  import wk_pkg::*;
  import wk_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Natural byte from the payload load
    input logic                    load_we,
    input logic                    load_slot,
    input logic [ByteRowWidth-1:0] load_index,
    input logic                    load_last_row,
    input logic [       Lanes-1:0] load_bits,
    input logic [       Lanes-1:0] load_parity,

    // Interleaved read and second parity
    input  logic                                      perm_slot,
    input  logic                                      perm_re,
    input  logic [       Lanes-1:0][ByteRowWidth-1:0] perm_addr,
    output logic [       Lanes-1:0]                   perm_bits,
    input  logic                                      perm_we,
    input  logic [ByteRowWidth-1:0]                   perm_index,
    input  logic                                      perm_last_row,
    input  logic [       Lanes-1:0]                   perm_parity,

    // Column read of rate matching, one address per row group parity
    input  logic                            match_re,
    input  logic [1:0][StreamAddrWidth-1:0] match_addr,
    output logic [1:0][      GroupBits-1:0] match_sys,
    output logic [1:0][      GroupBits-1:0] match_par1,
    output logic [1:0][      GroupBits-1:0] match_par2
);
  localparam int PairStreams = 2;

  logic pair_we;
  logic pair_odd;
  logic [StreamAddrWidth-1:0] pair_addr;
  logic [PairStreams-1:0][GroupBits-1:0] pair_data;
  logic par2_we;
  logic par2_odd;
  logic [StreamAddrWidth-1:0] par2_addr;
  logic [GroupBits-1:0] par2_data;

  // Block bits
  for (genvar bank = 0; bank < Lanes; bank++) begin : g_bank
    wk_ram_1r1w #(
        .Width(1),
        .Depth(BlockWords)
    ) u_block (
        .clk  (clk),
        .we   (load_we),
        .waddr({load_slot, load_index}),
        .wdata(load_bits[bank]),
        .re   (perm_re),
        .raddr({perm_slot, perm_addr[bank]}),
        .rdata(perm_bits[bank])
    );
  end

  // Systematic and first parity, staged together
  wk_enc_rows #(
      .Streams(PairStreams)
  ) u_pair_rows (
      .clk          (clk),
      .rst_n        (rst_n),
      .byte_we      (load_we),
      .byte_slot    (load_slot),
      .byte_index   (load_index),
      .byte_last_row(load_last_row),
      .byte_data    ({load_parity, load_bits}),
      .word_we      (pair_we),
      .word_odd     (pair_odd),
      .word_addr    (pair_addr),
      .word_data    (pair_data)
  );

  // Second parity in trellis step order
  wk_enc_rows #(
      .Streams(1)
  ) u_par2_rows (
      .clk          (clk),
      .rst_n        (rst_n),
      .byte_we      (perm_we),
      .byte_slot    (perm_slot),
      .byte_index   (perm_index),
      .byte_last_row(perm_last_row),
      .byte_data    (perm_parity),
      .word_we      (par2_we),
      .word_odd     (par2_odd),
      .word_addr    (par2_addr),
      .word_data    (par2_data)
  );

  for (genvar half = 0; half < 2; half++) begin : g_half
    logic [PairStreams*GroupBits-1:0] pair_q;

    wk_ram_1r1w #(
        .Width(PairStreams * GroupBits),
        .Depth(StreamWords)
    ) u_pair (
        .clk  (clk),
        .we   (pair_we && (pair_odd == 1'(half))),
        .waddr(pair_addr),
        .wdata(pair_data),
        .re   (match_re),
        .raddr(match_addr[half]),
        .rdata(pair_q)
    );

    wk_ram_1r1w #(
        .Width(GroupBits),
        .Depth(StreamWords)
    ) u_par2 (
        .clk  (clk),
        .we   (par2_we && (par2_odd == 1'(half))),
        .waddr(par2_addr),
        .wdata(par2_data),
        .re   (match_re),
        .raddr(match_addr[half]),
        .rdata(match_par2[half])
    );

    assign match_sys[half]  = pair_q[GroupBits-1:0];
    assign match_par1[half] = pair_q[PairStreams*GroupBits-1:GroupBits];
  end
endmodule
