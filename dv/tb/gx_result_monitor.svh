// Result stream monitor

typedef class gx_scoreboard;

class gx_result_monitor;
  virtual gx_axis_out_if vif;
  virtual gx_ctl_if ctl;
  gx_scoreboard scoreboard;
  int max_query_id;

  // Percentage of cycles with tready low
  int backpressure_percent = 0;

  int packets;
  longint unsigned last_word_cycle;

  function new(virtual gx_axis_out_if vif, virtual gx_ctl_if ctl, gx_scoreboard scoreboard,
               int queries);
    this.vif = vif;
    this.ctl = ctl;
    this.scoreboard = scoreboard;
    max_query_id = queries - 1;
  endfunction

  function void format_error(string text, bit [31:0] words[$]);
    string s = "";
    foreach (words[i]) s = {s, $sformatf(" %08h", words[i])};
    scoreboard.note_failure($sformatf("result format: %s (words%s)", text, s));
  endfunction

  // Decode one packet and check its layout
  function gx_result decode(bit [31:0] words[$]);
    gx_result r = new();
    bit [31:0] header = words[0];
    r.seq = header[15:0];
    r.status = header[17:16];
    r.field = header[30:18];
    if (header[31]) format_error("reserved header bit set", words);
    case (r.status)
      GX_OK: begin
        int last_id = -1;
        if (words.size() != 1 + (r.field + 1) / 2)
          format_error($sformatf("OK count %0d in a packet of %0d words", r.field, words.size()),
                       words);
        for (int i = 1; i < words.size(); i++) begin
          for (int half = 0; half < 2; half++) begin
            int id = half ? words[i][31:16] : words[i][15:0];
            int position = 2 * (i - 1) + half;
            if (position >= r.field) begin
              if (id != 'hFFFF) format_error("padding is not 0xFFFF", words);
            end else begin
              if (id <= last_id || id > max_query_id)
                format_error($sformatf("query ID %0d out of order or range", id), words);
              r.ids.push_back(id);
              last_id = id;
            end
          end
        end
      end
      GX_MALFORMED, GX_OVERFLOW: begin
        if (words.size() != 2) format_error("error packet is not two words", words);
        if (words.size() > 1) begin
          r.offset = words[1][24:0];
          if (words[1][31:25] != 0) format_error("offset word has bits above 24", words);
        end
        if (r.status == GX_MALFORMED && (r.field < 1 || r.field > 14))
          format_error("MALFORMED code out of range", words);
        if (r.status == GX_OVERFLOW && (r.field < 1 || r.field > 6))
          format_error("OVERFLOW limit out of range", words);
      end
      default: format_error("status 3", words);
    endcase
    return r;
  endfunction

  task run();
    bit [31:0] words[$];
    longint unsigned header_cycle;
    bit held = 0;
    bit [31:0] held_data;
    bit held_last;
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);

      // Discard a partial packet when the block is reset
      if (ctl.rst_n !== 1'b1) begin
        words.delete();
        held = 0;
      end

      // Check that a word offered and not taken stays until it is taken
      if (held && (vif.tvalid !== 1'b1 || vif.tdata !== held_data || vif.tlast !== held_last))
        scoreboard.note_failure("m_axis changed or dropped a word before it was taken");
      held = vif.tvalid === 1'b1 && vif.tready !== 1'b1;
      held_data = vif.tdata;
      held_last = vif.tlast;

      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        last_word_cycle = ctl.cycle;
        if (words.size() == 0) header_cycle = ctl.cycle;
        words.push_back(vif.tdata);
        if (vif.tlast === 1'b1) begin
          packets++;
          scoreboard.actual(decode(words), header_cycle);
          words.delete();
        end else if (words.size() > 2 + max_query_id / 2) begin
          format_error("packet longer than any result", words);
          words.delete();
        end
      end
      vif.tready <= !(backpressure_percent > 0 && $urandom_range(99) < backpressure_percent);
    end
  endtask
endclass
