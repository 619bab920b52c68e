package hwk_dma_pkg;
  import hwk_pkg::*;

  // register block per ring
  localparam logic [RegAddrW-1:0] MeasRingAddr = 16'h0700;
  localparam logic [RegAddrW-1:0] AcqRingAddr = 16'h0720;
  localparam int unsigned RingOffsetW = 5;

  localparam logic [RingOffsetW-1:0] BaseLoOffset = 5'h00;
  localparam logic [RingOffsetW-1:0] BaseHiOffset = 5'h04;
  localparam logic [RingOffsetW-1:0] SizeOffset = 5'h08;
  localparam logic [RingOffsetW-1:0] WrOffset = 5'h0C;
  localparam logic [RingOffsetW-1:0] RdOffset = 5'h10;
  localparam logic [RingOffsetW-1:0] DropsOffset = 5'h14;
  localparam logic [RingOffsetW-1:0] CtrlOffset = 5'h18;

  // ring geometry
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned RecordBytesLog2 = 6;
  localparam int unsigned BeatsPerRecord = RecordW / AxiDataW;
  localparam int unsigned BeatW = $clog2(BeatsPerRecord);
  localparam int unsigned RingIndexW = 16;
  localparam int unsigned RingSizeMin = 2;
  localparam int unsigned MeasFifoRecords = 64;
  localparam int unsigned AcqFifoRecords = 8;
  localparam int unsigned MaxInflight = 4;
  localparam int unsigned InflightW = $clog2(MaxInflight + 1);
  localparam int unsigned DropsW = 32;

  typedef logic [AxiAddrW-1:0] axi_addr_t;
  typedef logic [RingIndexW-1:0] ring_index_t;

  // axi constants
  localparam logic [7:0] BurstLen = 8'(BeatsPerRecord - 1);
  localparam logic [2:0] BurstSize = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;
  localparam logic [1:0] RespExOkay = 2'b01;

endpackage
