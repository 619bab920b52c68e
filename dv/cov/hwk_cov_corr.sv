module hwk_cov_corr
  import hwk_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      visit_valid_i,
    input logic      visit_ready_i,
    input visit_t    visit_i,
    input logic      be_valid_i,
    input logic      be_ready_i,
    input be_entry_t be_entry_i
);

  // modes of the visits and their changes
  logic        visit;
  chan_mode_e  mode;
  channel_t    chan;
  logic        seen_q   [NumChannels];
  chan_mode_e  mode_q   [NumChannels];
  generation_t gen_q    [NumChannels];
  logic        same_gen;
  logic        new_gen;
  chan_mode_e  last_mode;

  assign visit     = visit_valid_i && visit_ready_i && !visit_i.marker;
  assign mode      = visit_i.ctl.mode;
  assign chan      = visit_i.chan;
  assign same_gen  = seen_q[chan] && (gen_q[chan] == visit_i.ctl.gen);
  assign new_gen   = !seen_q[chan] || (gen_q[chan] != visit_i.ctl.gen);
  assign last_mode = mode_q[chan];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumChannels; k++) begin
        seen_q[k] <= 1'b0;
        mode_q[k] <= ModeOff;
        gen_q[k]  <= '0;
      end
    end else if (visit) begin
      seen_q[chan] <= 1'b1;
      mode_q[chan] <= mode;
      gen_q[chan]  <= visit_i.ctl.gen;
    end
  end

  visit_ca: cover property (@(posedge clk_i) visit && (mode == ModeCa));
  visit_cm: cover property (@(posedge clk_i) visit && (mode == ModeCm));
  visit_cl_search: cover property (@(posedge clk_i) visit && (mode == ModeClSearch));
  visit_cl_verify: cover property (@(posedge clk_i) visit && (mode == ModeClVerify));
  visit_cl: cover property (@(posedge clk_i) visit && (mode == ModeCl));
  install_ca: cover property (@(posedge clk_i) visit && new_gen && (mode == ModeCa));
  install_cm: cover property (@(posedge clk_i) visit && new_gen && (mode == ModeCm));
  install_cl: cover property (@(posedge clk_i) visit && new_gen && (mode == ModeCl));
  reinstall_other_mode: cover property (@(posedge clk_i) visit && new_gen && seen_q[chan] &&
      (last_mode != mode));
  cm_to_cl_search: cover property (@(posedge clk_i) visit && same_gen && (last_mode == ModeCm) &&
      (mode == ModeClSearch));
  cl_search_to_verify: cover property (@(posedge clk_i) visit && same_gen &&
      (last_mode == ModeClSearch) && (mode == ModeClVerify));
  cl_verify_to_cl: cover property (@(posedge clk_i) visit && same_gen &&
      (last_mode == ModeClVerify) && (mode == ModeCl));
  cl_verify_to_search: cover property (@(posedge clk_i) visit && same_gen &&
      (last_mode == ModeClVerify) && (mode == ModeClSearch));
  cl_search_back_to_cm: cover property (@(posedge clk_i) visit && same_gen &&
      (last_mode inside {ModeClSearch, ModeClVerify}) && (mode == ModeCm));

  // dump offsets, and an epoch before and after a dump of one block
  logic    entry;
  logic    dump;
  logic    epoch;
  logic    dump_seen_q  [NumChannels];
  block_t  dump_block_q [NumChannels];
  offset_t dump_offset_q[NumChannels];
  logic    epoch_seen_q [NumChannels];
  block_t  epoch_block_q[NumChannels];
  offset_t epoch_offset_q[NumChannels];
  channel_t entry_chan;
  logic    epoch_in_block;
  logic    dump_in_block;

  assign entry = be_valid_i && be_ready_i;
  assign dump  = entry && (be_entry_i.kind == EntryDump);
  assign epoch = entry && (be_entry_i.kind == EntryEpoch);
  assign entry_chan = be_entry_i.chan;
  assign epoch_in_block = epoch_seen_q[entry_chan] && (epoch_block_q[entry_chan] == be_entry_i.block);
  assign dump_in_block = dump_seen_q[entry_chan] && (dump_block_q[entry_chan] == be_entry_i.block);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumChannels; k++) begin
        dump_seen_q[k]  <= 1'b0;
        epoch_seen_q[k] <= 1'b0;
      end
    end else if (dump) begin
      dump_seen_q[entry_chan]   <= 1'b1;
      dump_block_q[entry_chan]  <= be_entry_i.block;
      dump_offset_q[entry_chan] <= be_entry_i.offset;
    end else if (epoch) begin
      epoch_seen_q[entry_chan]   <= 1'b1;
      epoch_block_q[entry_chan]  <= be_entry_i.block;
      epoch_offset_q[entry_chan] <= be_entry_i.offset;
    end
  end

  epoch_before_dump: cover property (@(posedge clk_i) (dump && epoch_in_block &&
      (epoch_offset_q[entry_chan] < be_entry_i.offset)) || (epoch && dump_in_block &&
      (be_entry_i.offset < dump_offset_q[entry_chan])));
  epoch_after_dump: cover property (@(posedge clk_i) (dump && epoch_in_block &&
      (epoch_offset_q[entry_chan] > be_entry_i.offset)) || (epoch && dump_in_block &&
      (be_entry_i.offset > dump_offset_q[entry_chan])));
  epoch_on_dump: cover property (@(posedge clk_i) (dump && epoch_in_block &&
      (epoch_offset_q[entry_chan] == be_entry_i.offset)) || (epoch && dump_in_block &&
      (be_entry_i.offset == dump_offset_q[entry_chan])));

  covergroup dump_offsets_cg @(posedge clk_i);
    option.per_instance = 1;
    dump_offset: coverpoint be_entry_i.offset iff (dump) {bins at[] = {[0 : BlockSamples - 1]};}
  endgroup

  dump_offsets_cg dump_offsets = new();

endmodule

bind hwk_corr_top hwk_cov_corr u_cov_corr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .visit_valid_i(visit_valid_i),
    .visit_ready_i(visit_ready_o),
    .visit_i      (visit_i),
    .be_valid_i   (be_valid_o),
    .be_ready_i   (be_ready_i),
    .be_entry_i   (be_entry_o)
);
