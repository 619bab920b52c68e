module hwk_env_stream_mon
  import hwk_pkg::*;
  import hwk_env_pkg::*;
(
  input logic          clk_core_i,
  input logic          rst_core_ni,
  input sample_index_t sample_index_o,
  input logic          stream_valid_o,
  input band_pair_t    stream_o
);
  always @(posedge clk_core_i) begin
    if (rst_core_ni && stream_valid_o && mon_keep_pairs) begin
      mon_pair_index.push_back(longint'(sample_index_o));
      mon_pairs.push_back({stream_o.l1, stream_o.l2});
    end
  end
endmodule
