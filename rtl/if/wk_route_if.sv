// Address generator to the memories: per-step bank routing and the stall
interface wk_route_if #(
    parameter int NumSiso = 8
);
  import wk_pkg::*;

  localparam int PairWidth = $clog2(KMax / NumSiso / 2);
  localparam int SelWidth = (NumSiso > 1) ? $clog2(NumSiso) : 1;

  logic stall;

  // Route of the next read transfer, index 0 is the even step
  logic rd_valid;
  logic [1:0][PairWidth-1:0] rd_addr;
  logic [1:0] rd_odd;
  logic rd_split;
  logic [1:0][NumSiso-1:0][SelWidth-1:0] rd_sel;

  // Route of the next write transfer, selects are per segment
  logic wr_valid;
  logic [1:0][PairWidth-1:0] wr_addr;
  logic [1:0] wr_odd;
  logic wr_split;
  logic [1:0][NumSiso-1:0][SelWidth-1:0] wr_sel;

  modport agen(
      output stall,
      output rd_valid,
      output rd_addr,
      output rd_odd,
      output rd_split,
      output rd_sel,
      output wr_valid,
      output wr_addr,
      output wr_odd,
      output wr_split,
      output wr_sel
  );

  modport mem(
      input stall,
      input rd_valid,
      input rd_addr,
      input rd_odd,
      input rd_split,
      input rd_sel,
      input wr_valid,
      input wr_addr,
      input wr_odd,
      input wr_split,
      input wr_sel
  );
endinterface
