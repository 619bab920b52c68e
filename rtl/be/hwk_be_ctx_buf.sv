`include "hwk_assert.svh"

module hwk_be_ctx_buf
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_lock_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      entry_dump_i,
    input  dump_ctx_t                 entry_ctx_i,
    input  logic                      disc_valid_i,
    input  logic        [3*DiscW-1:0] disc_i,
    input  logic                      lock_send_i,
    input  logic                      lock_valid_i,
    input  lock_out_t                 lock_i,
    input  logic                      filter_issue_i,
    input  logic                      issue_pop_i,
    input  logic                      ho_mode_valid_i,
    input  chan_mode_e                ho_mode_i,
    input  ho_report_t                ho_report_i,
    input  logic                      done_pop_i,
    output dump_ctx_t                 lock_ctx_o,
    output channel_t                  disc_chan_o,
    output disc_t                     lock_phase_err_o,
    output disc_t                     lock_code_err_o,
    output channel_t                  filter_lock_chan_o,
    output lock_flags_t               filter_flags_o,
    output logic                      filter_fetched_o,
    output dump_ctx_t                 filter_ctx_o,
    output dump_ctx_t                 issue_ctx_o,
    output dump_ctx_t                 done_ctx_o
);

  // Each group of fields is written by one step, so every stored bit has one write port, and
  // each step reads only the fields it uses. The previous prompt is read at dispatch and is not
  // kept. The loop-filter step takes its own copy of the dispatch fields it reads in its RAM
  // word, which has room beside the loop state and arms, so the flops below have no read port
  // for that step.
  typedef struct packed {
    channel_t                chan;
    chan_mode_e              mode;
    logic                    l2;
    logic [1:0]              coef_set;
    int_len_t                length;
    period_count_t           period;
    iq_t                     prompt;
    logic                    cl_first;
    accel_t                  accel;
    wide_t                   freq;
    wide_t                   code;
    iq_t [NumSearchArms-1:0] arms;
  } filter_part_t;

  typedef struct packed {
    channel_t    chan;
    generation_t gen;
    chan_mode_e  mode;
    logic        l2;
    logic        hold;
    dump_tag_t   tag;
    iq_t         prompt;
  } entry_part_t;

  typedef struct packed {
    disc_t phase_err;
    disc_t code_err;
    disc_t freq_err;
  } disc_part_t;

  typedef struct packed {
    logic       mode_valid;
    chan_mode_e mode;
    ho_report_t report;
  } ho_part_t;

  localparam int unsigned FilterPartW = $bits(filter_part_t);

  entry_part_t entry_q[RobDepth];
  disc_part_t disc_q[RobDepth];
  lock_out_t lock_q[RobDepth];
  ho_part_t ho_q[RobDepth];
  logic [RobPtrW-1:0] write_ptr_q;
  logic [RobPtrW-1:0] disc_ptr_q;
  logic [RobPtrW-1:0] lock_out_ptr_q;
  logic [RobPtrW-1:0] lock_ptr_q;
  logic [RobPtrW-1:0] filter_ptr_q;
  logic [RobPtrW-1:0] issue_ptr_q;
  logic [RobPtrW-1:0] done_ptr_q;

  always_ff @(posedge clk_i) begin
    if (entry_dump_i) begin
      entry_q[write_ptr_q] <= '{
          chan: entry_ctx_i.chan,
          gen: entry_ctx_i.gen,
          mode: entry_ctx_i.mode,
          l2: entry_ctx_i.l2,
          hold: entry_ctx_i.hold,
          tag: entry_ctx_i.tag,
          prompt: entry_ctx_i.prompt
      };
    end
    if (disc_valid_i) begin
      disc_q[disc_ptr_q] <= disc_i;
    end
    if (lock_valid_i) begin
      lock_q[lock_out_ptr_q] <= lock_i;
    end
    if (issue_pop_i) begin
      ho_q[issue_ptr_q] <= '{mode_valid: ho_mode_valid_i, mode: ho_mode_i, report: ho_report_i};
    end
  end

  // filter word, read by the loop-filter step only
  // The step's word is fetched into the ram output ahead of its use, in the cycle of the
  // previous filter start when the entry is there. Reads take the port first, and a write waits
  // for a free cycle, because the dispatched state and arms stay on entry_ctx_i until the next
  // dispatch.
  logic ram_en;
  logic ram_we;
  logic [RobPtrW-1:0] ram_addr;
  filter_part_t ram_wdata;
  filter_part_t ram_rdata;
  logic write_wait_q;
  logic [RobPtrW-1:0] write_addr_q;
  logic [RobPtrW:0] stored_q;
  logic fetched_q;
  logic fetch;
  logic [RobPtrW-1:0] fetch_addr;
  logic store;
  logic [RobPtrW-1:0] store_addr;

  always_comb begin
    fetch = 1'b0;
    fetch_addr = filter_ptr_q;
    if (filter_issue_i) begin
      fetch = (32'(stored_q) >= 2);
      fetch_addr = advance(filter_ptr_q, 1'b1);
    end else if (!fetched_q) begin
      fetch = (stored_q != '0);
    end
  end

  assign store = (entry_dump_i || write_wait_q) && !fetch;
  assign store_addr = write_wait_q ? write_addr_q : write_ptr_q;
  assign ram_en = fetch || store;
  assign ram_we = !fetch;
  assign ram_addr = fetch ? fetch_addr : store_addr;
  assign ram_wdata = '{
          chan: entry_ctx_i.chan,
          mode: entry_ctx_i.mode,
          l2: entry_ctx_i.l2,
          coef_set: entry_ctx_i.coef_set,
          length: entry_ctx_i.length,
          period: entry_ctx_i.tag.period,
          prompt: entry_ctx_i.prompt,
          cl_first: entry_ctx_i.cl_first,
          accel: entry_ctx_i.state.accel,
          freq: entry_ctx_i.state.freq,
          code: entry_ctx_i.state.code,
          arms: entry_ctx_i.cl_arms
      };

  hwk_ram_sp #(
      .Depth(RobDepth),
      .Width(FilterPartW)
  ) u_filter_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_wait_q <= 1'b0;
      write_addr_q <= '0;
      stored_q <= '0;
      fetched_q <= 1'b0;
    end else begin
      write_wait_q <= (entry_dump_i || write_wait_q) && !store;
      if (entry_dump_i) begin
        write_addr_q <= write_ptr_q;
      end
      stored_q  <= stored_q + (RobPtrW + 1)'(store) - (RobPtrW + 1)'(filter_issue_i);
      fetched_q <= fetch || (fetched_q && !filter_issue_i);
    end
  end

  // one pointer per step
  function automatic logic [RobPtrW-1:0] advance(logic [RobPtrW-1:0] ptr, logic step);
    if (!step) begin
      return ptr;
    end
    return (32'(ptr) == RobDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      disc_ptr_q <= '0;
      lock_out_ptr_q <= '0;
      lock_ptr_q <= '0;
      filter_ptr_q <= '0;
      issue_ptr_q <= '0;
      done_ptr_q <= '0;
    end else begin
      write_ptr_q <= advance(write_ptr_q, entry_dump_i);
      disc_ptr_q <= advance(disc_ptr_q, disc_valid_i);
      lock_out_ptr_q <= advance(lock_out_ptr_q, lock_valid_i);
      lock_ptr_q <= advance(lock_ptr_q, lock_send_i);
      filter_ptr_q <= advance(filter_ptr_q, filter_issue_i);
      issue_ptr_q <= advance(issue_ptr_q, issue_pop_i);
      done_ptr_q <= advance(done_ptr_q, done_pop_i);
    end
  end

  // lock step
  entry_part_t lock_entry;

  assign lock_entry = entry_q[lock_ptr_q];

  always_comb begin
    lock_ctx_o = '0;
    lock_ctx_o.chan = lock_entry.chan;
    lock_ctx_o.mode = lock_entry.mode;
    lock_ctx_o.tag = lock_entry.tag;
    lock_ctx_o.prompt = lock_entry.prompt;
  end

  assign disc_chan_o = entry_q[disc_ptr_q].chan;
  disc_part_t lock_disc;

  assign lock_disc = disc_q[lock_ptr_q];
  assign lock_phase_err_o = lock_disc.phase_err;
  assign lock_code_err_o = lock_disc.code_err;

  // loop-filter step
  disc_part_t filter_disc;

  assign filter_disc = disc_q[filter_ptr_q];
  lock_out_t filter_lock;

  assign filter_lock = lock_q[filter_ptr_q];
  assign filter_lock_chan_o = filter_lock.chan;
  assign filter_flags_o = filter_lock.flags;

  always_comb begin
    filter_ctx_o = '0;
    filter_ctx_o.chan = ram_rdata.chan;
    filter_ctx_o.mode = ram_rdata.mode;
    filter_ctx_o.l2 = ram_rdata.l2;
    filter_ctx_o.coef_set = ram_rdata.coef_set;
    filter_ctx_o.length = ram_rdata.length;
    filter_ctx_o.tag.period = ram_rdata.period;
    filter_ctx_o.prompt = ram_rdata.prompt;
    filter_ctx_o.cl_arms = ram_rdata.arms;
    filter_ctx_o.cl_first = ram_rdata.cl_first;
    filter_ctx_o.state.accel = ram_rdata.accel;
    filter_ctx_o.state.freq = ram_rdata.freq;
    filter_ctx_o.state.code = ram_rdata.code;
    filter_ctx_o.phase_err = filter_disc.phase_err;
    filter_ctx_o.code_err = filter_disc.code_err;
    filter_ctx_o.freq_err = filter_disc.freq_err;
  end

  // update issue
  entry_part_t issue_entry;
  lock_out_t   issue_lock;

  assign issue_entry = entry_q[issue_ptr_q];
  assign issue_lock  = lock_q[issue_ptr_q];

  always_comb begin
    issue_ctx_o = '0;
    issue_ctx_o.chan = issue_entry.chan;
    issue_ctx_o.gen = issue_entry.gen;
    issue_ctx_o.l2 = issue_entry.l2;
    issue_ctx_o.hold = issue_entry.hold;
    issue_ctx_o.tag.block = issue_entry.tag.block;
    issue_ctx_o.lock.align_valid = issue_lock.align_valid;
    issue_ctx_o.lock.period_adj = issue_lock.period_adj;
    issue_ctx_o.lock.int_len = issue_lock.int_len;
  end

  // retire
  entry_part_t done_entry;
  lock_out_t   done_lock;
  ho_part_t    done_ho;

  assign done_entry = entry_q[done_ptr_q];
  assign done_lock  = lock_q[done_ptr_q];
  assign done_ho    = ho_q[done_ptr_q];

  always_comb begin
    done_ctx_o = '0;
    done_ctx_o.chan = done_entry.chan;
    done_ctx_o.hold = done_entry.hold;
    done_ctx_o.prompt = done_entry.prompt;
    done_ctx_o.lock = done_lock;
    done_ctx_o.ho_mode_valid = done_ho.mode_valid;
    done_ctx_o.ho_mode = done_ho.mode;
    done_ctx_o.handover = done_ho.report;
  end

  assign filter_fetched_o = fetched_q;

  `HWK_ASSERT(write_wait_once_a, entry_dump_i |-> !write_wait_q, clk_i, rst_ni)
  `HWK_ASSERT(stored_bound_a, 32'(stored_q) <= RobDepth, clk_i, rst_ni)
  `HWK_ASSERT(filter_fetched_a, filter_issue_i |-> fetched_q, clk_i, rst_ni)
  `HWK_ASSERT(store_room_a, store |-> (32'(stored_q) < RobDepth), clk_i, rst_ni)
  `HWK_ASSERT(filter_word_a, fetched_q |-> (ram_rdata.chan == entry_q[filter_ptr_q].chan), clk_i,
              rst_ni)
  `HWK_ASSERT_KNOWN(pointers_known_a, {write_ptr_q, disc_ptr_q, lock_out_ptr_q, lock_ptr_q,
                                       filter_ptr_q, issue_ptr_q, done_ptr_q}, clk_i, rst_ni)

endmodule
