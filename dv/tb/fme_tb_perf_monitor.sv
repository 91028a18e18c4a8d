module fme_tb_perf_monitor
  import fme_pkg::*;
  import fme_tb_pkg::*;
#(
  parameter real CTU_RATE = 122400.0
) (
  input logic                clk,
  input logic                rst_n,
  input logic                notify_valid,
  input logic                notify_ready,
  input logic [CTX_W-1:0]    notify_ctx,
  input logic [POC_W-1:0]    notify_poc,
  input logic                m_axi_arvalid,
  input logic                m_axi_arready,
  input logic                m_axi_rvalid,
  input logic                m_axi_rready,
  input logic [AXI_ID_W-1:0] m_axi_rid,
  input logic                m_axi_awvalid,
  input logic                m_axi_awready,
  input logic                m_axi_wvalid,
  input logic                m_axi_wready
);

  localparam int IDS = 1 << AXI_ID_W;
  localparam int CONTEXTS = 1 << CTX_W;

  typedef struct {
    longint unsigned cycle;
    longint unsigned read_beats[IDS];
    longint unsigned write_beats;
    longint unsigned notify_stalled;
    longint unsigned ar_stalled;
    longint unsigned aw_stalled;
    longint unsigned w_stalled;
    longint unsigned r_busy;
  } counters_t;

  typedef struct {
    counters_t counters;
    int        ctx;
    longint    poc;
    int        picture;
  } notify_event_t;

  counters_t     now;
  notify_event_t events[$];
  int            pictures_seen[CONTEXTS];
  longint        last_poc[CONTEXTS];

  function automatic void clear();
    now = '{cycle: 0, read_beats: '{default: 0}, write_beats: 0, notify_stalled: 0, ar_stalled: 0,
            aw_stalled: 0, w_stalled: 0, r_busy: 0};
    events.delete();
    foreach (pictures_seen[ctx]) begin
      pictures_seen[ctx] = 0;
      last_poc[ctx] = -1;
    end
  endfunction

  initial clear();

  // port events, counted in the cycle of the handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear();
    end else begin
      now.cycle++;
      if (m_axi_rvalid && m_axi_rready) now.read_beats[m_axi_rid]++;
      if (m_axi_rvalid) now.r_busy++;
      if (m_axi_wvalid && m_axi_wready) now.write_beats++;
      if (notify_valid && !notify_ready) now.notify_stalled++;
      if (m_axi_arvalid && !m_axi_arready) now.ar_stalled++;
      if (m_axi_awvalid && !m_axi_awready) now.aw_stalled++;
      if (m_axi_wvalid && !m_axi_wready) now.w_stalled++;
      if (notify_valid && notify_ready) begin
        notify_event_t entry;
        automatic int ctx = int'(notify_ctx);
        if (longint'(notify_poc) != last_poc[ctx]) begin
          pictures_seen[ctx]++;
          last_poc[ctx] = longint'(notify_poc);
        end
        entry.counters = now;
        entry.ctx = ctx;
        entry.poc = longint'(notify_poc);
        entry.picture = pictures_seen[ctx];
        events.push_back(entry);
      end
    end
  end

  function automatic real per(longint unsigned amount, int count);
    return real'(amount) / real'(count);
  endfunction

  function automatic real share(longint unsigned amount, longint unsigned cycles);
    return 100.0 * real'(amount) / real'(cycles);
  endfunction

  // The window opens at the last notify beat of the first skip pictures of every context and
  // closes at the last beat. A negative result means no beat fell inside it.
  function automatic real summarize(int skip);
    int              start_index = -1;
    int              ctus;
    longint unsigned cycles;
    counters_t       first;
    counters_t       last;
    longint unsigned previous[CONTEXTS];
    bit              seen[CONTEXTS];
    longint unsigned worst = 0;
    int              worst_index = -1;
    longint unsigned read_total = 0;
    real             sustained;
    real             bytes;
    int              last_index[CONTEXTS];
    int              busy_index;
    int              busy_ctx = -1;

    // events are in time order, so the last one of a skipped picture opens the window
    foreach (events[index])
      if (events[index].picture <= skip) start_index = index;
    if (start_index < 0 || start_index + 1 >= events.size()) begin
      $display("measure: sustained_cycles_per_ctu=unavailable (no notify beat after the first %0d pictures)", skip);
      return -1.0;
    end

    first = events[start_index].counters;
    last = events[events.size()-1].counters;
    ctus = events.size() - 1 - start_index;
    cycles = last.cycle - first.cycle;
    sustained = per(cycles, ctus);
    $display("measure: sustained_cycles_per_ctu=%0.1f (%0d CTUs after the first %0d pictures of each context)",
             sustained, ctus, skip);

    // The same rate up to the last beat of the context that ends first, so the tail in which
    // fewer contexts run is left out. It is printed only, the limit holds the whole window.
    foreach (seen[ctx]) seen[ctx] = 1'b0;
    for (int index = start_index + 1; index < events.size(); index++) begin
      seen[events[index].ctx] = 1'b1;
      last_index[events[index].ctx] = index;
    end
    busy_index = events.size() - 1;
    foreach (seen[ctx])
      if (seen[ctx] && last_index[ctx] < busy_index) begin
        busy_index = last_index[ctx];
        busy_ctx = ctx;
      end
    if (busy_ctx >= 0 && busy_index > start_index)
      $display("measure: sustained_all_busy_cycles_per_ctu=%0.1f (%0d CTUs up to the last beat of context %0d)",
               per(events[busy_index].counters.cycle - first.cycle, busy_index - start_index),
               busy_index - start_index, busy_ctx);

    // worst gap between two notify beats of one context, later beat outside the skipped pictures
    foreach (seen[ctx]) seen[ctx] = 1'b0;
    foreach (events[index]) begin
      automatic int ctx = events[index].ctx;
      if (seen[ctx] && events[index].picture > skip && events[index].counters.cycle - previous[ctx] > worst) begin
        worst = events[index].counters.cycle - previous[ctx];
        worst_index = index;
      end
      seen[ctx] = 1'b1;
      previous[ctx] = events[index].counters.cycle;
    end
    if (worst_index >= 0)
      $display("measure: worst_ctu_interval_cycles=%0d (context %0d, POC %0d, picture %0d)", worst,
               events[worst_index].ctx, events[worst_index].poc, events[worst_index].picture);

    // traffic and port occupancy in the window
    for (int id = 0; id < IDS; id++) read_total += last.read_beats[id] - first.read_beats[id];
    bytes = 32.0 * per(read_total + last.write_beats - first.write_beats, ctus);
    $display("measure: window_read_bytes_per_ctu=%0.1f", 32.0 * per(read_total, ctus));
    for (int id = 0; id < IDS; id++)
      if (last.read_beats[id] != first.read_beats[id])
        $display("measure: window_read_bytes_per_ctu_id%0d=%0.1f", id,
                 32.0 * per(last.read_beats[id] - first.read_beats[id], ctus));
    $display("measure: window_write_bytes_per_ctu=%0.1f", 32.0 * per(last.write_beats - first.write_beats, ctus));
    $display("measure: traffic_gbytes_per_s=%0.2f (at %0.0f CTUs per second)", bytes * CTU_RATE / 1.0e9, CTU_RATE);
    $display("measure: window_cycles_notify_stalled=%0.1f%%", share(last.notify_stalled - first.notify_stalled, cycles));
    $display("measure: window_cycles_r_valid=%0.1f%%", share(last.r_busy - first.r_busy, cycles));
    $display("measure: window_cycles_ar_stalled=%0.1f%%", share(last.ar_stalled - first.ar_stalled, cycles));
    $display("measure: window_cycles_aw_stalled=%0.1f%%", share(last.aw_stalled - first.aw_stalled, cycles));
    $display("measure: window_cycles_w_stalled=%0.1f%%", share(last.w_stalled - first.w_stalled, cycles));
    return sustained;
  endfunction

endmodule
