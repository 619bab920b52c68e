package tb_dma_pkg;
  import hwk_pkg::*;

  localparam logic [15:0] MeasRingBase = 16'h0700;
  localparam logic [15:0] AcqRingBase = 16'h0720;
  localparam logic [15:0] BaseLoReg = 16'h00;
  localparam logic [15:0] BaseHiReg = 16'h04;
  localparam logic [15:0] SizeReg = 16'h08;
  localparam logic [15:0] WrReg = 16'h0C;
  localparam logic [15:0] RdReg = 16'h10;
  localparam logic [15:0] DropsReg = 16'h14;
  localparam logic [15:0] CtrlReg = 16'h18;

  localparam int unsigned NumRings = 2;
  localparam int unsigned RecordBeats = 8;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // seeded generator (xorshift64*)
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned bound);
      return (bound == 0) ? 0 : int'((next64() >> 32) % bound);
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // records carry their ring and sequence number, and every word is a hash of both
  function automatic logic [63:0] record_word(int unsigned ring, int unsigned seq, int unsigned k);
    longint unsigned z;
    z = {32'(ring), 32'(seq)} ^ (64'(k) << 56) ^ 64'hD6E8_FEB8_6659_FD93;
    z = (z ^ (z >> 32)) * 64'hD6E8_FEB8_6659_FD93;
    z = (z ^ (z >> 29)) * 64'h9E37_79B9_7F4A_7C15;
    return z ^ (z >> 32);
  endfunction

  function automatic record_t make_record(int unsigned ring, int unsigned seq);
    record_t rec;
    rec[63:0] = {16'hCAFE, 8'(ring), 8'h00, 32'(seq)};
    for (int unsigned k = 1; k < RecordBeats; k++) begin
      rec[64*k+:64] = record_word(ring, seq, k);
    end
    return rec;
  endfunction

  // returns the sequence number, or -1 for a record that was never produced
  function automatic longint record_seq(int unsigned ring, record_t rec);
    int unsigned seq;
    if (rec[63:48] != 16'hCAFE || rec[47:40] != 8'(ring)) return -1;
    seq = rec[31:0];
    if (rec != make_record(ring, seq)) return -1;
    return longint'(seq);
  endfunction

  // one completed burst as seen by the memory
  typedef struct {
    int unsigned id;
    logic [39:0] addr;
    record_t     data;
    logic [1:0]  resp;
  } burst_t;

  // ring as the specification defines it, checked against register reads
  class ring_model;
    int unsigned        ring;
    logic        [39:0] base;
    int unsigned        size;
    int unsigned        rd;
    int unsigned        wr;
    bit                 enable;
    bit                 stopped;
    bit                 unknown_id;
    int unsigned        produced;
    int unsigned        consumed;
    longint             last_seq;
    int unsigned        errors;
    string              name;

    function new(int unsigned ring);
      this.ring = ring;
      name = (ring == 0) ? "meas" : "acq";
      base = '0;
      size = 0;
      rd = 0;
      wr = 0;
      enable = 0;
      stopped = 0;
      unknown_id = 0;
      produced = 0;
      consumed = 0;
      last_seq = -1;
      errors = 0;
    endfunction

    function logic [15:0] reg_addr(logic [15:0] offset);
      return ((ring == 0) ? MeasRingBase : AcqRingBase) + offset;
    endfunction

    // expected response of a register write
    function bit write_refused(logic [15:0] offset, logic [31:0] value);
      case (offset)
        BaseLoReg: return enable || (value[5:0] != 0);
        BaseHiReg: return enable || (value > 255);
        SizeReg: return enable || (value < 2) || (value > 65535);
        RdReg: return value >= size;
        CtrlReg:
        return (value[0] && !enable && ((size < 2) || (rd >= size) || unknown_id))
            || (value[1] && unknown_id);
        default: return 1;
      endcase
    endfunction

    function void apply_write(logic [15:0] offset, logic [31:0] value);
      case (offset)
        BaseLoReg: base[31:0] = value;
        BaseHiReg: base[39:32] = value[7:0];
        SizeReg: size = value;
        RdReg: rd = value;
        CtrlReg: begin
          if (value[0] && !enable) begin
            wr = rd;
          end
          enable = value[0];
          if (value[1]) stopped = 0;
        end
        default: ;
      endcase
    endfunction

    function logic [31:0] read_value(logic [15:0] offset);
      case (offset)
        BaseLoReg: return base[31:0];
        BaseHiReg: return 32'(base[39:32]);
        SizeReg: return size;
        RdReg: return rd;
        CtrlReg: return {30'b0, stopped, enable};
        default: return 0;
      endcase
    endfunction

    function logic [39:0] slot_addr(int unsigned slot);
      return base + 40'(slot) * 64;
    endfunction
  endclass

endpackage
