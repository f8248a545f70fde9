// Outstanding-burst budget of wk_dma: the kept descriptor and completion bursts
module wk_dma_budget_checker
  import wk_pkg::*;
#(
    localparam int RdCountWidth = $clog2(MaxReadsOutstanding + 1),
    localparam int WrCountWidth = $clog2(MaxWritesOutstanding + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                  arvalid,
    input logic                  arready,
    input logic [AxiIdWidth-1:0] arid,
    input logic                  rvalid,
    input logic                  rready,
    input logic [AxiIdWidth-1:0] rid,
    input logic                  rlast,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AxiIdWidth-1:0] awid,
    input logic                  bvalid,
    input logic                  bready,
    input logic [AxiIdWidth-1:0] bid,

    input logic [NumRdClients-1:0] rd_burst_valid,
    input logic [NumRdClients-1:0] rd_burst_grant,
    input logic [NumWrClients-1:0] wr_burst_valid,
    input logic [NumWrClients-1:0] wr_burst_drop,
    input logic [NumWrClients-1:0] wr_burst_grant,

    input logic [RdCountWidth-1:0] rd_outstanding,
    input logic [RdCountWidth-1:0] rd_shared,
    input logic                    rd_room,
    input logic                    rd_shared_room,
    input logic [WrCountWidth-1:0] wr_outstanding,
    input logic [WrCountWidth-1:0] wr_shared,
    input logic                    wr_room,
    input logic                    wr_shared_room
);
  int   failures = 0;

  // Bursts of the other clients as the bus shows them
  int   reads_shared;
  int   writes_shared;
  int   reads_all;
  int   writes_all;
  logic ar_fire;
  logic ar_shared;
  logic r_shared;
  logic aw_fire;
  logic aw_shared;
  logic b_shared;

  assign ar_fire   = arvalid && arready;
  assign ar_shared = ar_fire && (int'(arid[AxiIdWidth-1:1]) != RdDesc);
  assign r_shared  = rvalid && rready && rlast && (int'(rid[AxiIdWidth-1:1]) != RdDesc);
  assign aw_fire   = awvalid && awready;
  assign aw_shared = aw_fire && (int'(awid[AxiIdWidth-1:1]) != WrCpl);
  assign b_shared  = bvalid && bready && (int'(bid[AxiIdWidth-1:1]) != WrCpl);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_shared <= 0;
      writes_shared <= 0;
      reads_all <= 0;
      writes_all <= 0;
    end else begin
      reads_shared <= reads_shared + int'(ar_shared) - int'(r_shared);
      writes_shared <= writes_shared + int'(aw_shared) - int'(b_shared);
      reads_all <= reads_all + int'(ar_fire) - int'(rvalid && rready && rlast);
      writes_all <= writes_all + int'(aw_fire) - int'(bvalid && bready);
    end
  end

  // Reservations
  a_rd_shared_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_shared <= MaxReadsOutstanding - 1)
  else begin
    failures++;
    $error("%0d reads of the other clients outstanding", reads_shared);
  end
  a_wr_shared_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes_shared <= MaxWritesOutstanding - 1)
  else begin
    failures++;
    $error("%0d writes of the other clients outstanding", writes_shared);
  end

  // Counters against the bus, a burst counts from its grant
  a_rd_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(rd_outstanding) == reads_all + int'(arvalid)
      && int'(rd_shared) == reads_shared + int'(arvalid && int'(arid[AxiIdWidth-1:1]) != RdDesc))
  else begin
    failures++;
    $error("read counts %0d and %0d off the bus", rd_outstanding, rd_shared);
  end
  a_wr_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(wr_outstanding) == writes_all + int'(awvalid)
      && int'(wr_shared) == writes_shared + int'(awvalid && int'(awid[AxiIdWidth-1:1]) != WrCpl))
  else begin
    failures++;
    $error("write counts %0d and %0d off the bus", wr_outstanding, wr_shared);
  end

  // Registered flags follow their counts
  a_rd_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_room == (int'(rd_outstanding) < MaxReadsOutstanding)
      && rd_shared_room == (int'(rd_shared) < MaxReadsOutstanding - 1))
  else begin
    failures++;
    $error("read budget flags out of step");
  end
  a_wr_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_room == (int'(wr_outstanding) < MaxWritesOutstanding)
      && wr_shared_room == (int'(wr_shared) < MaxWritesOutstanding - 1))
  else begin
    failures++;
    $error("write budget flags out of step");
  end

  // Grants only within the budget of their class
  for (genvar client = 0; client < NumRdClients; client++) begin : g_rd
    a_rd_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_burst_grant[client] |-> rd_burst_valid[client] && rd_room
        && (client == RdDesc || rd_shared_room))
    else begin
      failures++;
      $error("read client %0d granted outside its budget", client);
    end
  end
  for (genvar client = 0; client < NumWrClients; client++) begin : g_wr
    a_wr_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_burst_grant[client] && !wr_burst_drop[client] |-> wr_burst_valid[client] && wr_room
        && (client == WrCpl || wr_shared_room))
    else begin
      failures++;
      $error("write client %0d granted outside its budget", client);
    end
  end

  // The kept burst stays free for its client while the others are at their limit
  a_desc_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(rd_outstanding) - int'(rd_shared) == 0 |-> rd_room)
  else begin
    failures++;
    $error("no read burst left for the descriptor fetch");
  end
  a_cpl_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(wr_outstanding) - int'(wr_shared) == 0 |-> wr_room)
  else begin
    failures++;
    $error("no write burst left for the completion writes");
  end
endmodule
