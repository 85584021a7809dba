// Test plan cover points

class gx_coverage;
  virtual gx_ctl_if ctl;
  virtual gx_axis_in_if in_vif;
  virtual gx_axis_out_if out_vif;
  virtual gx_axil_if axil_vif;

  // Values of the sample in progress
  int status;
  int code;
  int doc_bytes;
  bit [3:0] keep;
  bit last;
  bit step_desc;
  bit step_wildcard;
  bit step_pred;
  int stream;
  int stall_cycles;
  bit overlapped;
  int request;
  int input_state;
  int output_state;

  // Stream state seen at the ports since the last reset
  bit in_document;
  int bytes_so_far;
  int out_words;
  longint unsigned docs_in;
  longint unsigned results_out;
  bit [31:0] ctrl;

  localparam int InputStream = 0;
  localparam int OutputStream = 1;

  localparam int InputIdle = 0;
  localparam int InputMidDocument = 1;
  localparam int OutputIdle = 0;
  localparam int OutputResultsOwed = 1;
  localparam int OutputMidPacket = 2;

  localparam int DrainIdle = 0;
  localparam int DrainMidDocument = 1;
  localparam int DrainResultsOwed = 2;
  localparam int DisableIdle = 3;
  localparam int DisableMidDocument = 4;
  localparam int DisableResultsOwed = 5;
  localparam int Resume = 6;

  covergroup result_cg;
    status_cp: coverpoint status {
      bins ok = {GX_OK}; bins malformed = {GX_MALFORMED}; bins overflow = {GX_OVERFLOW};
    }
  endgroup

  covergroup malformed_cg;
    code_cp: coverpoint code {
      bins utf8 = {1};
      bins char = {2};
      bins eof = {3};
      bins doctype = {4};
      bins xmldecl = {5};
      bins syntax = {6};
      bins root = {7};
      bins cdend = {8};
      bins refsyntax = {9};
      bins refname = {10};
      bins refchar = {11};
      bins mismatch = {12};
      bins dupattr = {13};
      bins comment = {14};
    }
  endgroup

  covergroup overflow_cg;
    limit_cp: coverpoint code {
      bins namelen = {1};
      bins attrs = {2};
      bins doclen = {3};
      bins depth = {4};
      bins active = {5};
      bins table_probe = {6};
    }
  endgroup

  covergroup query_cg;
    axis_cp: coverpoint step_desc {bins child = {0}; bins descendant = {1};}
    test_cp: coverpoint step_wildcard {bins name = {0}; bins star = {1};}
    predicate_cp: coverpoint step_pred {bins none = {0}; bins attribute = {1};}
    form_x: cross axis_cp, test_cp, predicate_cp;
  endgroup

  covergroup doc_size_cg;
    bytes_cp: coverpoint doc_bytes {
      bins empty = {0};
      bins one_beat = {[1 : 4]};
      bins short_doc = {[5 : 255]};
      bins medium_doc = {[256 : 4095]};
      bins long_doc = {[4096 : 65535]};
      bins very_long_doc = {[65536 : $]};
    }
  endgroup

  covergroup keep_cg;
    keep_cp: coverpoint keep {bins value[] = {[0 : 15]};}
    last_cp: coverpoint last {bins inside_doc = {0}; bins last_beat = {1};}
    keep_x: cross keep_cp, last_cp;
  endgroup

  covergroup stall_cg;
    stream_cp: coverpoint stream {
      bins input_stream = {InputStream}; bins output_stream = {OutputStream};
    }
    length_cp: coverpoint stall_cycles {
      bins one = {1}; bins few = {[2 : 7]}; bins many = {[8 : 63]}; bins long_stall = {[64 : $]};
    }
    overlap_cp: coverpoint overlapped {bins alone = {0}; bins both_streams = {1};}
    stall_x: cross stream_cp, length_cp;
  endgroup

  covergroup reset_cg;
    input_cp: coverpoint input_state {
      bins idle = {InputIdle}; bins mid_document = {InputMidDocument};
    }
    output_cp: coverpoint output_state {
      bins idle = {OutputIdle};
      bins results_owed = {OutputResultsOwed};
      bins mid_packet = {OutputMidPacket};
    }
    reset_x: cross input_cp, output_cp;
  endgroup

  covergroup drain_cg;
    request_cp: coverpoint request {
      bins drain_idle = {DrainIdle};
      bins drain_mid_document = {DrainMidDocument};
      bins drain_results_owed = {DrainResultsOwed};
      bins disable_idle = {DisableIdle};
      bins disable_mid_document = {DisableMidDocument};
      bins disable_results_owed = {DisableResultsOwed};
      bins resume = {Resume};
    }
  endgroup

  function new(virtual gx_ctl_if ctl, virtual gx_axis_in_if in_vif, virtual gx_axis_out_if out_vif,
               virtual gx_axil_if axil_vif);
    this.ctl = ctl;
    this.in_vif = in_vif;
    this.out_vif = out_vif;
    this.axil_vif = axil_vif;
    result_cg = new();
    malformed_cg = new();
    overflow_cg = new();
    query_cg = new();
    doc_size_cg = new();
    keep_cg = new();
    stall_cg = new();
    reset_cg = new();
    drain_cg = new();
  endfunction

  // Sample every step of a loaded query set
  function void sample_queries(gx_query queries[$]);
    foreach (queries[i]) begin
      foreach (queries[i].steps[s]) begin
        step_desc = queries[i].steps[s].desc;
        step_wildcard = queries[i].steps[s].name == "*";
        step_pred = queries[i].steps[s].has_pred;
        query_cg.sample();
      end
    end
  endfunction

  function void forget_traffic();
    in_document = 0;
    bytes_so_far = 0;
    out_words = 0;
    docs_in = 0;
    results_out = 0;
    ctrl = 0;
  endfunction

  // Classify the traffic in flight for the reset and drain points
  function void note_traffic();
    input_state = in_document ? InputMidDocument : InputIdle;
    if (out_words > 0) output_state = OutputMidPacket;
    else if (docs_in > results_out) output_state = OutputResultsOwed;
    else output_state = OutputIdle;
  endfunction

  function void input_beat();
    keep = in_vif.tkeep;
    last = in_vif.tlast === 1'b1;
    keep_cg.sample();
    bytes_so_far += $countones(in_vif.tkeep);
    if (last) begin
      doc_bytes = bytes_so_far;
      doc_size_cg.sample();
      bytes_so_far = 0;
      in_document  = 0;
      docs_in++;
    end else begin
      in_document = 1;
    end
  endfunction

  function void output_beat();
    bit [31:0] word = out_vif.tdata;
    if (out_words == 0) begin
      status = word[17:16];
      code   = word[30:18];
      result_cg.sample();
      if (status == GX_MALFORMED) malformed_cg.sample();
      if (status == GX_OVERFLOW) overflow_cg.sample();
    end
    out_words++;
    if (out_vif.tlast === 1'b1) begin
      out_words = 0;
      results_out++;
    end
  endfunction

  // Sample a CTRL write that stops or restarts acceptance
  function void ctrl_write(bit [31:0] value);
    bit running = ctrl[0] && !ctrl[1];
    bit stopping = !value[0] || value[1];
    note_traffic();
    if (running && stopping) begin
      if (input_state == InputMidDocument)
        request = value[1] ? DrainMidDocument : DisableMidDocument;
      else if (output_state != OutputIdle)
        request = value[1] ? DrainResultsOwed : DisableResultsOwed;
      else request = value[1] ? DrainIdle : DisableIdle;
      drain_cg.sample();
    end else if (!running && !stopping) begin
      request = Resume;
      drain_cg.sample();
    end
    ctrl = value;
  endfunction

  function void end_stall(int which, ref int cycles, ref bit other_seen);
    stream = which;
    stall_cycles = cycles;
    overlapped = other_seen;
    stall_cg.sample();
    cycles = 0;
    other_seen = 0;
  endfunction

  task run();
    bit was_running = 0;
    bit have_address = 0;
    bit have_data = 0;
    bit [11:0] address;
    bit [31:0] data;
    int in_stall = 0;
    int out_stall = 0;
    bit in_overlap = 0;
    bit out_overlap = 0;
    forget_traffic();
    forever begin
      bit in_stalled;
      bit out_stalled;
      @(posedge ctl.clk);

      // Sample the traffic that a reset cuts off
      if (ctl.rst_n !== 1'b1) begin
        if (was_running) begin
          note_traffic();
          reset_cg.sample();
        end
        was_running = 0;
        have_address = 0;
        have_data = 0;
        in_stall = 0;
        out_stall = 0;
        in_overlap = 0;
        out_overlap = 0;
        forget_traffic();
        continue;
      end
      was_running = 1;

      // Measure stalls on both streams
      in_stalled  = in_vif.tvalid === 1'b1 && in_vif.tready !== 1'b1;
      out_stalled = out_vif.tvalid === 1'b1 && out_vif.tready !== 1'b1;
      if (in_stalled) begin
        in_stall++;
        in_overlap |= out_stalled;
      end else if (in_stall > 0) begin
        end_stall(InputStream, in_stall, in_overlap);
      end
      if (out_stalled) begin
        out_stall++;
        out_overlap |= in_stalled;
      end else if (out_stall > 0) begin
        end_stall(OutputStream, out_stall, out_overlap);
      end

      // Follow both streams
      if (in_vif.tvalid === 1'b1 && in_vif.tready === 1'b1) input_beat();
      if (out_vif.tvalid === 1'b1 && out_vif.tready === 1'b1) output_beat();

      // Pair the write address and data of a CTRL write
      if (axil_vif.awvalid === 1'b1 && axil_vif.awready === 1'b1) begin
        address = axil_vif.awaddr;
        have_address = 1;
      end
      if (axil_vif.wvalid === 1'b1 && axil_vif.wready === 1'b1) begin
        data = axil_vif.wdata;
        have_data = 1;
      end
      if (have_address && have_data) begin
        if (address[11:2] == GX_REG_CTRL[11:2]) ctrl_write(data);
        have_address = 0;
        have_data = 0;
      end
    end
  endtask
endclass
