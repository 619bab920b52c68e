`include "hwk_assert.svh"

module hwk_env_ring_mon
  import hwk_pkg::*;
  import hwk_env_pkg::*;
(
  input logic          clk_core_i,
  input logic          rst_core_ni,
  input sample_index_t sample_index_o,
  input logic        ring_req_valid_i,
  input logic        ring_req_ready_o,
  input ring_req_t   ring_req_i,
  input logic        ring_valid_o,
  input sample_duo_t ring_data_o
);
  ring_req_t   pending[$];
  stream_obs_t current;
  int          beat = 0;

  always @(posedge clk_core_i) begin
    if (!rst_core_ni) begin
      pending.delete();
      beat = 0;
    end else begin
      mon_core_cycles = mon_core_cycles + 1;
      if (beat != 0 || ring_valid_o) mon_ring_active_cycles = mon_ring_active_cycles + 1;
      if (ring_req_valid_i && ring_req_ready_o) pending.push_back(ring_req_i);
      if (ring_valid_o) begin
        mon_ring_beats = mon_ring_beats + 1;
        if (pending.size() == 0) begin
          mon_errors++;
          $display("[ring_mon] beat with no request outstanding");
        end else begin
          current.band = pending[0].band;
          current.ring_block = pending[0].ring_block;
          current.samples[2*beat] = ring_data_o.first;
          current.samples[2*beat+1] = ring_data_o.second;
          if (beat == VisitBeats - 1) begin
            current.written_block = longint'(sample_index_o >> OffsetW);
            if (mon_keep_streams) mon_streams.push_back(current);
            void'(pending.pop_front());
            beat = 0;
          end else begin
            beat = beat + 1;
          end
        end
      end
    end
  end

  `HWK_ASSERT(mon_ring_req_stable, ring_req_valid_i && !ring_req_ready_o |=> ring_req_valid_i
              && $stable(ring_req_i), clk_core_i, rst_core_ni)
  `HWK_ASSERT_KNOWN(mon_ring_valid_known, ring_valid_o, clk_core_i, rst_core_ni)
endmodule
