package hwk_sp_pkg;

  import hwk_pkg::*;

  localparam int unsigned FifoDepthLog2 = 3;
  localparam int unsigned RingWords = 8192;
  localparam int unsigned RingAddrW = 13;
  localparam int unsigned WordIndexW = 6;
  localparam int unsigned PrefetchWords = 4;

  localparam int unsigned NumBins = 64;
  localparam int unsigned BinIndexW = 6;
  localparam int unsigned BinCountW = 25;
  localparam int unsigned WindowW = 25;
  localparam logic [WindowW-1:0] WindowDefault = 25'd16368;
  localparam logic [WindowW-1:0] WindowMin = 25'd16;
  localparam logic [WindowW-1:0] WindowMax = 25'd16777216;

  // register offsets
  localparam logic [RegAddrW-1:0] AddrSpStatus = 16'h0400;
  localparam logic [RegAddrW-1:0] AddrHistWindow = 16'h0404;
  localparam logic [RegAddrW-1:0] AddrHistCtrl = 16'h0408;
  localparam logic [RegAddrW-1:0] AddrHistSeq = 16'h040C;
  localparam logic [RegAddrW-1:0] AddrHistBin = 16'h0500;

  typedef logic [BinCountW-1:0] bin_count_t;

  // bin index is 32 band + 16 component + code + 8
  function automatic logic [BinIndexW-1:0] bin_index(logic band, logic component,
                                                     sample_code_t code);
    return {band, component, ~code[SampleCodeW-1], code[SampleCodeW-2:0]};
  endfunction

endpackage
