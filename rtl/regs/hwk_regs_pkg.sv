package hwk_regs_pkg;

  import hwk_pkg::*;

  localparam logic [31:0] IdValue = 32'h484B_4731;

  typedef enum logic [1:0] {
    KindTarget = 2'd0,
    KindLocal  = 2'd1,
    KindError  = 2'd2
  } access_kind_e;

  typedef enum logic [7:0] {
    LocalId            = 8'h00,
    LocalIrqStatus     = 8'h10,
    LocalIrqEnable     = 8'h14,
    LocalSampleIndexLo = 8'h20,
    LocalSampleIndexHi = 8'h24,
    LocalRoundLo       = 8'h28,
    LocalRoundHi       = 8'h2C
  } local_reg_e;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef struct packed {
    access_kind_e kind;
    reg_target_e  target;
  } decode_t;

  // address ranges of the register map
  function automatic decode_t decode(logic [RegAddrW-1:0] addr);
    decode_t result;
    result.kind   = KindTarget;
    result.target = RegSched;
    if (addr < 16'h0100) begin
      result.kind = KindLocal;
    end else if (addr < 16'h0400) begin
      result.target = RegSched;
    end else if (addr < 16'h0600) begin
      result.target = RegSp;
    end else if (addr < 16'h0700) begin
      result.target = RegMeas;
    end else if (addr < 16'h0800) begin
      result.target = RegDma;
    end else if (addr < 16'h1000) begin
      result.target = RegBe;
    end else if (addr < 16'h2000) begin
      result.target = RegAcq;
    end else if (addr < 16'h2A00) begin
      result.target = RegMeas;
    end else begin
      result.kind = KindError;
    end
    return result;
  endfunction

endpackage
