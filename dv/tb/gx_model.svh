// Reference model

// Growable list of ints, for queues kept per open element
class gx_int_list;
  int v[$];
endclass

class gx_model;
  int doc_limit;
  int depth_limit;
  int active_limit;
  gx_active_counter counter;

  // MALFORMED codes and OVERFLOW limits
  typedef enum int {
    MAL_UTF8 = 1,
    MAL_CHAR = 2,
    MAL_EOF = 3,
    MAL_DOCTYPE = 4,
    MAL_XMLDECL = 5,
    MAL_SYNTAX = 6,
    MAL_ROOT = 7,
    MAL_CDEND = 8,
    MAL_REFSYNTAX = 9,
    MAL_REFNAME = 10,
    MAL_REFCHAR = 11,
    MAL_MISMATCH = 12,
    MAL_DUPATTR = 13,
    MAL_COMMENT = 14
  } malformed_e;

  typedef enum int {
    OVF_NAMELEN = 1,
    OVF_ATTRS   = 2,
    OVF_DOCLEN  = 3,
    OVF_DEPTH   = 4,
    OVF_ACTIVE  = 5,
    OVF_TABLE   = 6
  } overflow_e;

  typedef enum int {
    S_MISC,
    S_LT,
    S_BANG,
    S_COMMENT_DASH,
    S_COMMENT,
    S_CDATA_OPEN,
    S_CDATA,
    S_PI_START,
    S_PI_TARGET,
    S_PI_QMARK,
    S_PI_BODY,
    S_STAG_NAME,
    S_STAG_SPACE,
    S_STAG_AFTER_VALUE,
    S_STAG_SLASH,
    S_ATTR_NAME,
    S_ATTR_EQ,
    S_ATTR_QUOTE,
    S_ATTR_VALUE,
    S_ETAG_START,
    S_ETAG_NAME,
    S_ETAG_SPACE,
    S_TEXT,
    S_REF_AMP,
    S_REF_NAME,
    S_REF_HASH,
    S_REF_HEX_START,
    S_REF_DEC,
    S_REF_HEX
  } state_e;

  // Query set, one flat entry per step
  protected gx_query      query_set      [ $];
  protected int           sym_of[string];
  protected int           step_query     [ $];
  protected bit           step_desc      [ $];
  protected int           step_sym       [ $];
  protected bit           step_last      [ $];
  protected bit           step_has_pred  [ $];
  protected int           step_pred_sym  [ $];
  protected string        step_pred_value[ $];
  protected int           first_steps    [ $];

  // Per-step stamps that keep a child's position list free of repeats
  protected int           stamp          [ $];
  protected int           stamp_now;

  // Open elements: name, position list and active-set size
  protected string        open_name      [ $];
  protected int           item_buf       [];
  protected int           item_top;
  protected int           item_lo        [ $];
  protected int           item_hi        [ $];
  protected gx_int_list   open_set       [ $];
  protected int           active_used;
  protected bit           hit            [ $];

  // Byte-level state
  protected state_e       state;
  protected int           depth;
  protected bit           root_done;
  protected int           lt_off;
  protected int           dashes;
  protected int           brackets;
  protected int           cdata_index;
  protected bit           pi_qmark;
  protected int           pi_off;
  protected byte unsigned name_buf       [ $];
  protected string        tag_name;
  protected string        attr_names     [ $];
  protected string        attr_values    [ $];
  protected string        value_text;
  protected int           value_len;
  protected byte unsigned quote;
  protected bit           value_cr;
  protected bit           ref_in_value;
  protected int           ref_value;
  protected byte unsigned ref_name       [ $];
  protected int           ref_length;

  // UTF-8 decoder state
  protected int           utf_need;
  protected byte unsigned utf_lo;
  protected byte unsigned utf_hi;
  protected byte unsigned utf_lead;
  protected int           utf_index;
  protected bit           utf_ef_bf;

  // First violation
  protected bit           failed;
  protected int           fail_status;
  protected int           fail_code;
  protected int           fail_offset;

  function new(bit small_build);
    doc_limit    = 16777216;
`ifdef GX_BUILD_LARGE_PNR
    depth_limit  = 64;
    active_limit = 1024;
`else
    depth_limit  = small_build ? 64 : 256;
    active_limit = small_build ? 1024 : 8192;
`endif
    counter      = null;
    item_buf     = new[4096];
  endfunction

  // Give every query name a symbol and flatten the steps
  function void set_queries(gx_query queries[$]);
    int next_sym = 0;
    query_set = queries;
    sym_of.delete();
    step_query.delete();
    step_desc.delete();
    step_sym.delete();
    step_last.delete();
    step_has_pred.delete();
    step_pred_sym.delete();
    step_pred_value.delete();
    first_steps.delete();

    foreach (queries[q]) begin
      foreach (queries[q].steps[j]) begin
        gx_step_t s = queries[q].steps[j];
        if (s.name != "*" && !sym_of.exists(s.name)) sym_of[s.name] = next_sym++;
        if (s.has_pred && !sym_of.exists(s.pred_attr)) sym_of[s.pred_attr] = next_sym++;
      end
    end

    foreach (queries[q]) begin
      int n = queries[q].steps.size();
      if (n > 0) first_steps.push_back(step_query.size());
      foreach (queries[q].steps[j]) begin
        gx_step_t s = queries[q].steps[j];
        step_query.push_back(q);
        step_desc.push_back(s.desc);
        step_sym.push_back(s.name == "*" ? -1 : sym_of[s.name]);
        step_last.push_back(j == n - 1);
        step_has_pred.push_back(s.has_pred);
        step_pred_sym.push_back(s.has_pred ? sym_of[s.pred_attr] : -1);
        step_pred_value.push_back(s.has_pred ? s.pred_value : "");
      end
    end

    stamp.delete();
    foreach (step_query[g]) stamp.push_back(0);
    stamp_now = 0;
  endfunction

  // CRC-32C of a string's bytes
  static function int unsigned crc32c(string s);
    int unsigned c = 32'hFFFFFFFF;
    for (int i = 0; i < s.len(); i++) begin
      c ^= {24'd0, s[i]};
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F63B78) : (c >> 1);
    end
    return ~c;
  endfunction

  // Name equality as the tag stack and attribute check see it
  function bit names_equal(string a, string b);
    bit known_a = sym_of.exists(a);
    bit known_b = sym_of.exists(b);
    if (known_a || known_b) return known_a && known_b && a == b;
    if (a.len() != b.len()) return 0;
    if (a == b) return 1;
    return crc32c(a) == crc32c(b);
  endfunction

  function gx_result evaluate(gx_bytes_t doc);
    gx_result r = new();
    int length = doc.size();

    reset_document();
    for (int i = 0; i < length && !failed; i++) begin
      if (i >= doc_limit) begin
        fail(GX_OVERFLOW, OVF_DOCLEN, doc_limit);
        break;
      end
      check_encoding(doc[i], i);
      if (!failed) step(doc[i], i);
    end
    if (!failed && (state != S_MISC || !root_done)) fail(GX_MALFORMED, MAL_EOF, length);

    r.seq = 0;
    if (failed) begin
      r.status = fail_status;
      r.field  = fail_code;
      r.offset = fail_offset;
    end else begin
      r.status = GX_OK;
      r.offset = 0;
      foreach (hit[q]) if (hit[q]) r.ids.push_back(query_set[q].id);
      r.ids = r.ids.unique();
      r.ids.sort();
      r.field = r.ids.size();
    end
    return r;
  endfunction

  protected function void reset_document();
    state       = S_MISC;
    depth       = 0;
    root_done   = 0;
    failed      = 0;
    utf_need    = 0;
    utf_ef_bf   = 0;
    brackets    = 0;
    active_used = 1;
    open_name.delete();
    item_lo.delete();
    item_hi.delete();
    open_set.delete();
    hit.delete();
    foreach (query_set[q]) hit.push_back(0);

    // Document node: the first step of every query
    item_top = 0;
    foreach (first_steps[k]) push_item(first_steps[k]);
    item_lo.push_back(0);
    item_hi.push_back(item_top);
    if (counter != null) begin
      gx_int_list start = new();
      start.v.push_back(counter.start_state());
      open_set.push_back(start);
    end
  endfunction

  protected function void fail(int status, int code, int offset);
    if (failed) return;
    failed      = 1;
    fail_status = status;
    fail_code   = code;
    fail_offset = offset;
  endfunction

  protected function void push_item(int g);
    if (item_top == item_buf.size()) item_buf = new[2 * item_buf.size()] (item_buf);
    item_buf[item_top++] = g;
  endfunction

  // UTF-8 and Char checks
  protected function void check_encoding(byte unsigned b, int off);
    if (utf_need == 0) begin
      if (b < 8'h80) begin
        if (b < 8'h20 && b != 8'h09 && b != 8'h0A && b != 8'h0D) fail(GX_MALFORMED, MAL_CHAR, off);
      end else if (b < 8'hC2) begin
        fail(GX_MALFORMED, MAL_UTF8, off);
      end else if (b < 8'hE0) begin
        utf_need = 1;
        utf_lo   = 8'h80;
        utf_hi   = 8'hBF;
      end else if (b < 8'hF0) begin
        utf_need = 2;
        utf_lo   = (b == 8'hE0) ? 8'hA0 : 8'h80;
        utf_hi   = (b == 8'hED) ? 8'h9F : 8'hBF;
      end else if (b < 8'hF5) begin
        utf_need = 3;
        utf_lo   = (b == 8'hF0) ? 8'h90 : 8'h80;
        utf_hi   = (b == 8'hF4) ? 8'h8F : 8'hBF;
      end else begin
        fail(GX_MALFORMED, MAL_UTF8, off);
      end
      utf_lead  = b;
      utf_index = 0;
      return;
    end

    if (b < utf_lo || b > utf_hi) begin
      fail(GX_MALFORMED, MAL_UTF8, off);
      return;
    end
    utf_index++;
    if (utf_lead == 8'hEF && utf_index == 1) utf_ef_bf = (b == 8'hBF);
    if (utf_lead == 8'hEF && utf_index == 2 && utf_ef_bf && b >= 8'hBE)
      fail(GX_MALFORMED, MAL_CHAR, off);
    utf_need--;
    utf_lo = 8'h80;
    utf_hi = 8'hBF;
  endfunction

  protected static function bit is_space(byte unsigned b);
    return b == 8'h20 || b == 8'h09 || b == 8'h0A || b == 8'h0D;
  endfunction

  protected static function bit is_name_start(byte unsigned b);
    return (b >= "A" && b <= "Z") || (b >= "a" && b <= "z") || b == "_" || b == ":" || b >= 8'h80;
  endfunction

  protected static function bit is_name_char(byte unsigned b);
    return is_name_start(b) || (b >= "0" && b <= "9") || b == "." || b == "-";
  endfunction

  protected static function int hex_value(byte unsigned b);
    if (b >= "0" && b <= "9") return int'(b) - int'("0");
    if (b >= "a" && b <= "f") return int'(b) - int'("a") + 10;
    if (b >= "A" && b <= "F") return int'(b) - int'("A") + 10;
    return -1;
  endfunction

  protected function string name_string();
    string s = "";
    foreach (name_buf[k]) s = {s, string'(name_buf[k])};
    return s;
  endfunction

  // Count a name byte, with the name-length limit
  protected function void add_name_byte(byte unsigned b, int off);
    if (name_buf.size() == 255) fail(GX_OVERFLOW, OVF_NAMELEN, off);
    else name_buf.push_back(b);
  endfunction

  protected function void add_value_byte(byte unsigned b);
    value_len++;
    if (value_len <= 33) value_text = {value_text, string'(b)};
  endfunction

  // Append a code point to the value in UTF-8
  protected function void add_value_char(int cp);
    if (cp < 'h80) begin
      add_value_byte(cp[7:0]);
    end else if (cp < 'h800) begin
      add_value_byte(8'hC0 | 8'(cp[10:6]));
      add_value_byte(8'h80 | 8'(cp[5:0]));
    end else if (cp < 'h10000) begin
      add_value_byte(8'hE0 | 8'(cp[15:12]));
      add_value_byte(8'h80 | 8'(cp[11:6]));
      add_value_byte(8'h80 | 8'(cp[5:0]));
    end else begin
      add_value_byte(8'hF0 | 8'(cp[20:18]));
      add_value_byte(8'h80 | 8'(cp[17:12]));
      add_value_byte(8'h80 | 8'(cp[11:6]));
      add_value_byte(8'h80 | 8'(cp[5:0]));
    end
  endfunction

  protected function state_e content_state();
    brackets = 0;
    return depth > 0 ? S_TEXT : S_MISC;
  endfunction

  // End of a reference at its ';'
  protected function void end_reference(int cp);
    if (ref_in_value) begin
      add_value_char(cp);
      value_cr = 0;
      state    = S_ATTR_VALUE;
    end else begin
      brackets = 0;
      state    = S_TEXT;
    end
  endfunction

  protected function void start_reference(bit in_value);
    ref_in_value = in_value;
    state        = S_REF_AMP;
  endfunction

  // One markup byte
  protected function void step(byte unsigned b, int off);
    case (state)
      S_MISC: begin
        if (b == "<") begin
          lt_off = off;
          state  = S_LT;
        end else if (!is_space(b)) begin
          fail(GX_MALFORMED, MAL_ROOT, off);
        end
      end

      S_LT: begin
        if (b == "/") begin
          if (depth == 0) fail(GX_MALFORMED, MAL_ROOT, off);
          else begin
            name_buf.delete();
            state = S_ETAG_START;
          end
        end else if (b == "!") begin
          state = S_BANG;
        end else if (b == "?") begin
          pi_off = lt_off;
          state  = S_PI_START;
        end else if (is_name_start(b)) begin
          if (depth == 0 && root_done) fail(GX_MALFORMED, MAL_ROOT, off);
          else begin
            name_buf.delete();
            name_buf.push_back(b);
            state = S_STAG_NAME;
          end
        end else begin
          fail(GX_MALFORMED, MAL_SYNTAX, off);
        end
      end

      S_BANG: begin
        if (b == "-") state = S_COMMENT_DASH;
        else if (b == "[") begin
          if (depth == 0) fail(GX_MALFORMED, MAL_ROOT, off);
          else begin
            cdata_index = 0;
            state       = S_CDATA_OPEN;
          end
        end else if (b == "D" && depth == 0 && !root_done) fail(GX_MALFORMED, MAL_DOCTYPE, off);
        else fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_COMMENT_DASH: begin
        if (b == "-") begin
          dashes = 0;
          state  = S_COMMENT;
        end else fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_COMMENT: begin
        if (dashes == 2) begin
          if (b == ">") state = content_state();
          else fail(GX_MALFORMED, MAL_COMMENT, off);
        end else if (b == "-") dashes++;
        else dashes = 0;
      end

      S_CDATA_OPEN: begin
        string word = "CDATA[";
        if (b != word[cdata_index]) fail(GX_MALFORMED, MAL_SYNTAX, off);
        else if (cdata_index == 5) begin
          brackets = 0;
          state    = S_CDATA;
        end else cdata_index++;
      end

      S_CDATA: begin
        if (b == "]") begin
          if (brackets < 2) brackets++;
        end else if (b == ">" && brackets == 2) state = content_state();
        else brackets = 0;
      end

      S_PI_START: begin
        if (is_name_start(b)) begin
          name_buf.delete();
          name_buf.push_back(b);
          state = S_PI_TARGET;
        end else fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_PI_TARGET: begin
        if (is_name_char(b)) begin
          if (name_buf.size() < 4) name_buf.push_back(b);
        end else if (is_space(b) || b == "?") begin
          if (name_buf.size() == 3 && (name_buf[0] | 8'h20) == "x" && (name_buf[1] | 8'h20) == "m" &&
              (name_buf[2] | 8'h20) == "l" &&
              !(pi_off == 0 && name_buf[0] == "x" && name_buf[1] == "m" && name_buf[2] == "l"))
            fail(GX_MALFORMED, MAL_XMLDECL, off);
          else if (b == "?") state = S_PI_QMARK;
          else begin
            pi_qmark = 0;
            state    = S_PI_BODY;
          end
        end else fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_PI_QMARK: begin
        if (b == ">") state = content_state();
        else fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_PI_BODY: begin
        if (b == ">" && pi_qmark) state = content_state();
        else pi_qmark = (b == "?");
      end

      S_STAG_NAME: begin
        if (is_name_char(b)) add_name_byte(b, off);
        else if (is_space(b) || b == "/" || b == ">") begin
          if (depth + 1 > depth_limit) fail(GX_OVERFLOW, OVF_DEPTH, off);
          else begin
            tag_name = name_string();
            attr_names.delete();
            attr_values.delete();
            if (b == ">") start_tag_done(0, off);
            else state = (b == "/") ? S_STAG_SLASH : S_STAG_SPACE;
          end
        end else fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_STAG_SPACE: begin
        if (is_space(b)) state = S_STAG_SPACE;
        else if (b == "/") state = S_STAG_SLASH;
        else if (b == ">") start_tag_done(0, off);
        else if (is_name_start(b)) begin
          if (attr_names.size() == 32) fail(GX_OVERFLOW, OVF_ATTRS, off);
          else begin
            name_buf.delete();
            name_buf.push_back(b);
            state = S_ATTR_NAME;
          end
        end else fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_STAG_AFTER_VALUE: begin
        if (is_space(b)) state = S_STAG_SPACE;
        else if (b == "/") state = S_STAG_SLASH;
        else if (b == ">") start_tag_done(0, off);
        else fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_STAG_SLASH: begin
        if (b == ">") start_tag_done(1, off);
        else fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_ATTR_NAME: begin
        if (is_name_char(b)) add_name_byte(b, off);
        else if (is_space(b) || b == "=") begin
          string name = name_string();
          foreach (attr_names[k]) begin
            if (names_equal(attr_names[k], name)) begin
              fail(GX_MALFORMED, MAL_DUPATTR, off);
              break;
            end
          end
          attr_names.push_back(name);
          state = (b == "=") ? S_ATTR_QUOTE : S_ATTR_EQ;
        end else fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_ATTR_EQ: begin
        if (b == "=") state = S_ATTR_QUOTE;
        else if (!is_space(b)) fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_ATTR_QUOTE: begin
        if (b == "\"" || b == "'") begin
          quote      = b;
          value_text = "";
          value_len  = 0;
          value_cr   = 0;
          state      = S_ATTR_VALUE;
        end else if (!is_space(b)) fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_ATTR_VALUE: begin
        if (b == quote) begin
          attr_values.push_back(value_text);
          state = S_STAG_AFTER_VALUE;
        end else if (b == "<") fail(GX_MALFORMED, MAL_SYNTAX, off);
        else if (b == "&") start_reference(1);
        else if (b == 8'h0A && value_cr) value_cr = 0;
        else begin
          add_value_byte(is_space(b) ? 8'h20 : b);
          value_cr = (b == 8'h0D);
        end
      end

      S_ETAG_START: begin
        if (is_name_start(b)) begin
          name_buf.push_back(b);
          state = S_ETAG_NAME;
        end else fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_ETAG_NAME: begin
        if (is_name_char(b)) add_name_byte(b, off);
        else if (is_space(b) || b == ">") begin
          if (!names_equal(open_name[depth-1], name_string()))
            fail(GX_MALFORMED, MAL_MISMATCH, off);
          else if (b == ">") end_tag_done();
          else state = S_ETAG_SPACE;
        end else fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_ETAG_SPACE: begin
        if (b == ">") end_tag_done();
        else if (!is_space(b)) fail(GX_MALFORMED, MAL_SYNTAX, off);
      end

      S_TEXT: begin
        if (b == "<") begin
          lt_off = off;
          state  = S_LT;
        end else if (b == "&") start_reference(0);
        else if (b == "]") begin
          if (brackets < 2) brackets++;
        end else if (b == ">" && brackets == 2) fail(GX_MALFORMED, MAL_CDEND, off);
        else brackets = 0;
      end

      S_REF_AMP: begin
        if (is_name_start(b)) begin
          ref_name.delete();
          ref_name.push_back(b);
          ref_length = 1;
          state      = S_REF_NAME;
        end else if (b == "#") state = S_REF_HASH;
        else fail(GX_MALFORMED, MAL_REFSYNTAX, off);
      end

      S_REF_NAME: begin
        if (is_name_char(b)) begin
          ref_length++;
          if (ref_length <= 4) ref_name.push_back(b);
        end else if (b == ";") begin
          string entity = "";
          foreach (ref_name[k]) entity = {entity, string'(ref_name[k])};
          if (ref_length > 4) fail(GX_MALFORMED, MAL_REFNAME, off);
          else if (entity == "lt") end_reference("<");
          else if (entity == "gt") end_reference(">");
          else if (entity == "amp") end_reference("&");
          else if (entity == "apos") end_reference("'");
          else if (entity == "quot") end_reference("\"");
          else fail(GX_MALFORMED, MAL_REFNAME, off);
        end else fail(GX_MALFORMED, MAL_REFSYNTAX, off);
      end

      S_REF_HASH: begin
        if (b >= "0" && b <= "9") begin
          ref_value = int'(b) - int'("0");
          state     = S_REF_DEC;
        end else if (b == "x") state = S_REF_HEX_START;
        else fail(GX_MALFORMED, MAL_REFSYNTAX, off);
      end

      S_REF_HEX_START: begin
        if (hex_value(b) >= 0) begin
          ref_value = hex_value(b);
          state     = S_REF_HEX;
        end else fail(GX_MALFORMED, MAL_REFSYNTAX, off);
      end

      S_REF_DEC, S_REF_HEX: begin
        int digit = (state == S_REF_DEC) ? ((b >= "0" && b <= "9") ? int'(b) - int'("0") : -1) : hex_value(
            b
        );
        if (digit >= 0) begin
          ref_value = ref_value * ((state == S_REF_DEC) ? 10 : 16) + digit;
          if (ref_value > 'h10FFFF) ref_value = 'h110000;
        end else if (b == ";") begin
          if (ref_value == 'h9 || ref_value == 'hA || ref_value == 'hD ||
              (ref_value >= 'h20 && ref_value <= 'hD7FF) ||
              (ref_value >= 'hE000 && ref_value <= 'hFFFD) ||
              (ref_value >= 'h10000 && ref_value <= 'h10FFFF))
            end_reference(ref_value);
          else fail(GX_MALFORMED, MAL_REFCHAR, off);
        end else fail(GX_MALFORMED, MAL_REFSYNTAX, off);
      end
    endcase
  endfunction

  // Whether the element passes one step's name test and predicate
  protected function bit step_matches(int g, int elem_sym, int attr_syms[$]);
    if (step_sym[g] >= 0 && step_sym[g] != elem_sym) return 0;
    if (!step_has_pred[g]) return 1;
    foreach (attr_syms[k]) begin
      if (attr_syms[k] == step_pred_sym[g] && attr_values[k].len() <= 32 &&
          attr_values[k] == step_pred_value[g])
        return 1;
    end
    return 0;
  endfunction

  // Start tag closed at its '>'
  protected function void start_tag_done(bit empty, int off);
    int elem_sym = sym_of.exists(tag_name) ? sym_of[tag_name] : -1;
    int attr_syms[$];
    int parent_lo = item_lo[depth];
    int parent_hi = item_hi[depth];
    int child_lo = item_top;

    // Active-state entries of a non-empty element
    if (!empty && counter != null) begin
      gx_int_list next = new();
      counter.next_set(open_set[depth].v, tag_name, attr_names, attr_values, 0, next.v);
      if (active_used + next.v.size() > active_limit) begin
        fail(GX_OVERFLOW, OVF_ACTIVE, off);
        return;
      end
      active_used += next.v.size();
      open_set.push_back(next);
    end

    // Advance every position of the parent
    foreach (attr_names[k])
    attr_syms.push_back(sym_of.exists(attr_names[k]) ? sym_of[attr_names[k]] : -1);
    stamp_now++;
    for (int k = parent_lo; k < parent_hi; k++) begin
      int g = item_buf[k];
      if (step_desc[g] && !empty && stamp[g] != stamp_now) begin
        stamp[g] = stamp_now;
        push_item(g);
      end
      if (step_matches(g, elem_sym, attr_syms)) begin
        if (step_last[g]) hit[step_query[g]] = 1;
        else if (!empty && stamp[g+1] != stamp_now) begin
          stamp[g+1] = stamp_now;
          push_item(g + 1);
        end
      end
    end

    if (empty) begin
      if (depth == 0) root_done = 1;
      state = content_state();
      return;
    end

    open_name.push_back(tag_name);
    item_lo.push_back(child_lo);
    item_hi.push_back(item_top);
    depth++;
    state = content_state();
  endfunction

  // End tag closed at its '>'
  protected function void end_tag_done();
    item_top = item_lo[depth];
    void'(open_name.pop_back());
    void'(item_lo.pop_back());
    void'(item_hi.pop_back());
    if (counter != null) begin
      gx_int_list done = open_set.pop_back();
      active_used -= done.v.size();
    end
    depth--;
    if (depth == 0) root_done = 1;
    state = content_state();
  endfunction
endclass
