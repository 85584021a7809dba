// Document stream driver

// One document with its expected result and timing
class gx_doc_item;
  int index;
  string label;
  gx_bytes_t bytes;
  gx_result expected;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  bit sent;

  // Most cycles from the last beat to the result header, checked when not negative, and the
  // cycles measured
  int latency_limit = -1;
  int latency = -1;

  // Hold tvalid low for pause_cycles after the beat that carries byte pause_at
  int pause_at = -1;
  int pause_cycles;
  bit paused;

  // Exact tkeep of every beat, tlast on the last; empty for random beats
  bit [3:0] layout[$];
endclass

class gx_axis_driver;
  virtual gx_axis_in_if vif;
  virtual gx_ctl_if ctl;
  gx_doc_item pending[$];

  // Stimulus switches, percentages per beat
  int hole_percent = 0;
  int idle_percent = 0;
  int max_idle = 4;
  int zero_keep_percent = 0;
  int gap_percent = 0;

  // Paced source: one beat every beat_period cycles, and a pause of pause_min to pause_max
  // idle cycles after pause_percent of the beats. Zero period sends as fast as taken.
  int beat_period = 0;
  int pause_percent = 0;
  int pause_min = 2;
  int pause_max = 4;
  longint unsigned pause_total;

  // Figures
  longint unsigned bytes_sent;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  bit busy;
  int unsigned resets_before_doc;
  gx_doc_item current;
  int current_sent;

  function new(virtual gx_axis_in_if vif, virtual gx_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  function void set_stimulus(int holes, int idles, int zero_keep, int gaps);
    hole_percent = holes;
    idle_percent = idles;
    zero_keep_percent = zero_keep;
    gap_percent = gaps;
  endfunction

  function void set_pacing(int period, int percent, int shortest, int longest);
    beat_period = period;
    pause_percent = percent;
    pause_min = shortest;
    pause_max = longest;
  endfunction

  function void clear_figures();
    pause_total = 0;
    bytes_sent  = 0;
    first_cycle = 0;
    last_cycle  = 0;
  endfunction

  task idle_bus();
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tkeep  <= 4'h0;
    vif.tdata  <= 32'h0;
  endtask

  function void queue_doc(gx_doc_item item);
    pending.push_back(item);
  endfunction

  function bit idle();
    return pending.size() == 0 && !busy;
  endfunction

  function bit chance(int percent);
    return percent > 0 && $urandom_range(99) < percent;
  endfunction

  // Hold one beat until it is taken or the block is reset
  task send_beat(bit [31:0] data, bit [3:0] keep, bit last);
    if (ctl.rst_n !== 1'b1) return;
    vif.tdata  <= data;
    vif.tkeep  <= keep;
    vif.tlast  <= last;
    vif.tvalid <= 1'b1;
    do @(posedge vif.clk); while (vif.tready !== 1'b1 && ctl.rst_n === 1'b1);
    if (first_cycle == 0) first_cycle = ctl.cycle;
    last_cycle = ctl.cycle;
  endtask

  task drive_doc(gx_doc_item item);
    int n = item.bytes.size();
    int next = 0;
    int beat = 0;
    bit done = 0;
    bit exact = item.layout.size() > 0;
    int unsigned resets_before = ctl.resets;
    while (!done) begin
      bit [31:0] data = $urandom;
      bit [3:0] keep;
      bit last;

      // Insert idle cycles between beats
      if (chance(idle_percent)) begin
        vif.tvalid <= 1'b0;
        repeat ($urandom_range(max_idle, 1)) @(posedge vif.clk);
      end

      // Drop the rest of the document after a reset that came during a pause
      if (ctl.resets != resets_before) break;

      // Fill the kept lanes, or send a beat without bytes
      if (exact) begin
        keep = item.layout[beat];
        for (int lane = 0; lane < 4; lane++) begin
          if (keep[lane]) begin
            data[8*lane+:8] = item.bytes[next];
            next++;
          end
        end
      end else if (chance(zero_keep_percent)) begin
        keep = 4'h0;
      end else begin
        keep = chance(hole_percent) ? 4'($urandom_range(15, 1)) : 4'hF;
        for (int lane = 0; lane < 4; lane++) begin
          if (keep[lane] && next < n) begin
            data[8*lane+:8] = item.bytes[next];
            next++;
          end else begin
            keep[lane] = 1'b0;
          end
        end
      end

      // End the document, sometimes on a separate beat without bytes
      if (exact) last = beat == item.layout.size() - 1;
      else last = next == n && !(keep != 0 && chance(zero_keep_percent));
      beat++;
      send_beat(data, keep, last);
      if (beat == 1) item.first_cycle = ctl.cycle;
      bytes_sent += $countones(keep);
      current_sent += $countones(keep);
      done = last || ctl.rst_n !== 1'b1;

      // Pause inside the document once its byte pause_at is out
      if (!done && !item.paused && item.pause_at >= 0 && next > item.pause_at) begin
        item.paused = 1;
        vif.tvalid <= 1'b0;
        repeat (item.pause_cycles) @(posedge vif.clk);
      end

      // Pace the beats, with a pause now and then
      if (!done && beat_period > 1) begin
        vif.tvalid <= 1'b0;
        repeat (beat_period - 1) @(posedge vif.clk);
      end
      if (!done && chance(pause_percent)) begin
        int idle = $urandom_range(pause_max, pause_min);
        vif.tvalid <= 1'b0;
        repeat (idle) @(posedge vif.clk);
        pause_total += idle;
      end
    end
    item.last_cycle = ctl.cycle;
    item.sent = 1;
  endtask

  task run();
    idle_bus();
    forever begin
      if (pending.size() == 0) begin
        vif.tvalid <= 1'b0;
        @(posedge vif.clk);
      end else begin
        gx_doc_item item = pending.pop_front();
        current = item;
        current_sent = 0;
        busy = 1;
        resets_before_doc = ctl.resets;
        drive_doc(item);

        // Restart at a document boundary after a reset of the block, dropping the queue
        if (ctl.rst_n !== 1'b1 || ctl.resets != resets_before_doc) pending.delete();
        busy = 0;
        if (chance(gap_percent) || pending.size() == 0) vif.tvalid <= 1'b0;
        if (beat_period > 1 && ctl.rst_n === 1'b1) begin
          vif.tvalid <= 1'b0;
          repeat (beat_period - 1) @(posedge vif.clk);
        end
      end
    end
  endtask
endclass
