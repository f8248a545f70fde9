// Route checks of the interleaver address generator against a reference permutation, of
// bits for the binary code and of couples for the double-binary code
module wk_il_agen_chk
  import wk_pkg::*;
#(
    parameter  int NumSiso   = 8,
    localparam int PairWidth = $clog2(KMax / NumSiso / 2),
    localparam int SelWidth  = (NumSiso > 1) ? $clog2(NumSiso) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic hi_interleaved,
    input logic hi_serialize,
    input logic [KWidth-1:0] hi_k,
    input logic hi_db,
    input il_entry_t entry,
    input logic siso_rd_valid,
    input logic [PairWidth-1:0] siso_rd_pair,
    input logic siso_wr_valid,
    input logic [PairWidth-1:0] siso_wr_pair,
    input logic rd_valid,
    input logic [1:0][PairWidth-1:0] rd_addr,
    input logic [1:0] rd_odd,
    input logic rd_split,
    input logic [1:0][NumSiso-1:0][SelWidth-1:0] rd_sel,
    input logic wr_valid,
    input logic [1:0][PairWidth-1:0] wr_addr,
    input logic [1:0] wr_odd,
    input logic wr_split,
    input logic [1:0][NumSiso-1:0][SelWidth-1:0] wr_sel
);
  function automatic int position(int pair, int lane, int step);
    int k = int'(hi_k);
    int natural_pos = lane * (k / NumSiso) + 2 * pair + step;
    longint value;
    if (!hi_interleaved) return natural_pos;
    value = longint'(entry.p) * longint'(natural_pos) + longint'(entry.q[natural_pos%4]);
    return int'(value % longint'(k));
  endfunction

  // Couple of a double-binary step: couple c sits in segment c / L' at pair offset c mod L'
  function automatic int couple(int pair, int lane);
    int n = int'(hi_k) / 2;
    int natural_couple = lane * (n / NumSiso) + pair;
    longint value;
    if (!hi_interleaved) return natural_couple;
    value = longint'(entry.p) * longint'(natural_couple) +
        longint'(entry.q[natural_couple%4]);
    return int'(value % longint'(n));
  endfunction

  // Both accesses of a double-binary step route the couple, the even access to the odd
  // array and the odd access to the even array on odd interleaved steps
  function automatic logic db_route_ok(int pair, logic [1:0][PairWidth-1:0] addr,
                                       logic [1:0] odd,
                                       logic [1:0][NumSiso-1:0][SelWidth-1:0] sel,
                                       bit per_lane);
    int   len = int'(hi_k) / 2 / NumSiso;
    bit   swap = hi_interleaved && (pair % 2 == 1);
    logic ok = 1'b1;
    for (int step = 0; step < 2; step++) begin
      if (int'(odd[step]) != (step ^ int'(swap))) ok = 1'b0;
      for (int lane = 0; lane < NumSiso; lane++) begin
        int c = couple(pair, lane);
        int segment = c / len;
        if (int'(addr[step]) != c % len) ok = 1'b0;
        if (per_lane && int'(sel[step][lane]) != segment) ok = 1'b0;
        if (!per_lane && int'(sel[step][segment]) != lane) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Every lane lands in the segment and at the offset of its own position
  function automatic logic route_ok(int pair, logic [1:0][PairWidth-1:0] addr, logic [1:0] odd,
                                    logic [1:0][NumSiso-1:0][SelWidth-1:0] sel, bit per_lane);
    int   len = int'(hi_k) / NumSiso;
    logic ok = 1'b1;
    if (hi_db) return db_route_ok(pair, addr, odd, sel, per_lane);
    for (int step = 0; step < 2; step++) begin
      for (int lane = 0; lane < NumSiso; lane++) begin
        int pos = position(pair, lane, step);
        int segment = pos / len;
        int offset = pos % len;
        if (int'(addr[step]) != offset / 2 || int'(odd[step]) != offset % 2) ok = 1'b0;
        if (per_lane && int'(sel[step][lane]) != segment) ok = 1'b0;
        if (!per_lane && int'(sel[step][segment]) != lane) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  logic rd_xfer;
  logic wr_xfer;
  logic rd_route_ok;
  logic wr_route_ok;

  assign rd_xfer = siso_rd_valid && !stall;
  assign wr_xfer = siso_wr_valid && !stall;

  always_comb begin
    rd_route_ok = 1'b1;
    wr_route_ok = 1'b1;
    if (rd_xfer && rd_valid) begin
      rd_route_ok = route_ok(int'(siso_rd_pair), rd_addr, rd_odd, rd_sel, 1'b1);
    end
    if (wr_xfer && wr_valid) begin
      wr_route_ok = route_ok(int'(siso_wr_pair), wr_addr, wr_odd, wr_sel, 1'b0);
    end
  end

  a_read_route_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_xfer |-> rd_valid)
  else $error("read transfer without a route");

  a_write_route_ready :
  assert property (@(posedge clk) disable iff (!rst_n) wr_xfer |-> wr_valid)
  else $error("write transfer without a route");

  a_read_lane_segment :
  assert property (@(posedge clk) disable iff (!rst_n) rd_route_ok)
  else $error("read lane routed away from the segment of its position");

  a_write_lane_segment :
  assert property (@(posedge clk) disable iff (!rst_n) wr_route_ok)
  else $error("write lane routed away from the segment of its position");

  a_read_collision_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_xfer && (rd_odd[0] == rd_odd[1] || hi_serialize)) |-> rd_split)
  else $error("colliding or serialized read step not split");

  a_write_collision_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_xfer && (wr_odd[0] == wr_odd[1] || hi_serialize)) |-> wr_split)
  else $error("colliding or serialized write step not split");

  a_split_stalls :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((rd_xfer && rd_split) || (wr_xfer && wr_split)) |=> stall)
  else $error("split step without a stall cycle");
endmodule
