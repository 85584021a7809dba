// Reference lexer model

// One expected or observed event with the name or value bytes that it ends
class gx_lex_rec;
  int           ev;
  int           off;
  int           status;
  int           code;
  bit           isval;
  byte unsigned bytes  [$];
  bit           refm   [$];

  function string to_string();
    string s;
    s = $sformatf("ev %0d off %0d", ev, off);
    if (ev == 9) s = {s, $sformatf(" status %0d code %0d", status, code)};
    if (bytes.size() > 0) begin
      s = {s, isval ? " value '" : " name '"};
      foreach (bytes[i])
      s = {
        s,
        (bytes[i] >= 32 && bytes[i] < 127) ? $sformatf(
            "%c", bytes[i]
        ) : $sformatf(
            "\\x%02x", bytes[i]
        )
      };
      s = {s, "'"};
      if (isval) begin
        s = {s, " ref "};
        foreach (refm[i]) s = {s, refm[i] ? "1" : "0"};
      end
    end
    return s;
  endfunction

  function bit same_as(gx_lex_rec other);
    if (ev != other.ev || off != other.off) return 0;
    if (ev == 9 && (status != other.status || code != other.code)) return 0;
    if (bytes.size() != other.bytes.size()) return 0;
    if (bytes.size() > 0 && isval != other.isval) return 0;
    foreach (bytes[i]) if (bytes[i] != other.bytes[i]) return 0;
    if (isval) foreach (refm[i]) if (refm[i] != other.refm[i]) return 0;
    return 1;
  endfunction
endclass

// Sequential model of ingress and lexer, one byte at a time
class gx_lex_model;
  // Parser modes
  typedef enum int {
    M_TEXT,
    M_LT,
    M_STAG,
    M_TAG,
    M_AFTER_VALUE,
    M_EMPTY,
    M_ANAME,
    M_AEQ_WAIT,
    M_AEQ,
    M_VALUE,
    M_ETAG_START,
    M_ETAG,
    M_ETAG_WS,
    M_BANG,
    M_BANG_DASH,
    M_CDATA_OPEN,
    M_CDATA,
    M_COMMENT,
    M_PI_START,
    M_PI_TARGET,
    M_PI_CLOSE,
    M_PI_BODY,
    M_REF
  } mode_e;

  gx_lex_rec    recs                                              [$];
  bit           failed;
  int           mark_off;

  // Parser state
  mode_e        mode;
  mode_e        ref_return;
  int           region;  // 0 before the root, 1 inside, 2 after
  int           depth;
  int           attrs;
  byte unsigned name                                              [$];
  byte unsigned value                                             [$];
  bit           vref                                              [$];
  byte unsigned refbuf                                            [$];
  byte unsigned target                                            [$];
  int           target_start;
  int           quote;
  int           brackets;
  int           dashes;
  int           cdata_index;
  int           pi_question;
  int           name_kind;  // 1 start tag, 2 attribute, 3 end tag

  // Encoding state
  int           need;
  int           lo;
  int           hi;
  int           cp;

  function void exc(int status, int code, int off);
    gx_lex_rec r = new();
    r.ev = 9;
    r.off = off;
    r.status = status;
    r.code = code;
    recs.push_back(r);
    failed = 1;
  endfunction

  function void event_rec(int ev, int off, bit with_name, bit with_value);
    gx_lex_rec r = new();
    r.ev  = ev;
    r.off = off;
    if (with_name) begin
      r.bytes = name;
      r.isval = 0;
    end
    if (with_value) begin
      r.bytes = value;
      r.refm  = vref;
      r.isval = 1;
    end
    recs.push_back(r);
  endfunction

  static function bit is_ws(byte unsigned c);
    return c == 8'h20 || c == 8'h09 || c == 8'h0A || c == 8'h0D;
  endfunction

  static function bit is_start(byte unsigned c);
    return (c >= "A" && c <= "Z") || (c >= "a" && c <= "z") || c == "_" || c == ":" || c >= 8'h80;
  endfunction

  static function bit is_name(byte unsigned c);
    return is_start(c) || (c >= "0" && c <= "9") || c == "." || c == "-";
  endfunction

  static function bit is_digit(byte unsigned c);
    return c >= "0" && c <= "9";
  endfunction

  static function bit is_hex(byte unsigned c);
    return is_digit(c) || (c >= "a" && c <= "f") || (c >= "A" && c <= "F");
  endfunction

  static function byte unsigned lower(byte unsigned c);
    return (c >= "A" && c <= "Z") ? c + 32 : c;
  endfunction

  // Encoding check; returns 1 and raises the exception on a bad byte
  function bit encoding(byte unsigned c, int i);
    if (need > 0) begin
      if (c < lo || c > hi) begin
        exc(1, 1, i);
        return 1;
      end
      cp = (cp << 6) | (c & 8'h3F);
      need--;
      lo = 8'h80;
      hi = 8'hBF;
      if (need == 0 && (cp == 32'hFFFE || cp == 32'hFFFF)) begin
        exc(1, 2, i);
        return 1;
      end
      return 0;
    end
    if (c < 8'h80) begin
      if (c < 8'h20 && c != 8'h09 && c != 8'h0A && c != 8'h0D) begin
        exc(1, 2, i);
        return 1;
      end
    end else if (c < 8'hC2) begin
      exc(1, 1, i);
      return 1;
    end else if (c < 8'hE0) begin
      need = 1;
      cp   = c & 8'h1F;
    end else if (c < 8'hF0) begin
      need = 2;
      cp   = c & 8'h0F;
      lo   = (c == 8'hE0) ? 8'hA0 : 8'h80;
      hi   = (c == 8'hED) ? 8'h9F : 8'hBF;
    end else if (c < 8'hF5) begin
      need = 3;
      cp   = c & 8'h07;
      lo   = (c == 8'hF0) ? 8'h90 : 8'h80;
      hi   = (c == 8'hF4) ? 8'h8F : 8'hBF;
    end else begin
      exc(1, 1, i);
      return 1;
    end
    return 0;
  endfunction

  // Judge a finished reference held in refbuf (without '&' and ';')
  function void judge_ref(int i);
    string s = "";
    longint v = 0;
    bit hex;
    foreach (refbuf[k]) s = {s, string'(refbuf[k])};
    if (refbuf[0] == "#") begin
      hex = refbuf.size() > 1 && refbuf[1] == "x";
      for (int k = hex ? 2 : 1; k < refbuf.size(); k++) begin
        int d = is_digit(refbuf[k]) ? refbuf[k] - "0" : lower(refbuf[k]) - "a" + 10;
        v = v * (hex ? 16 : 10) + d;
        if (v > 64'h7FFFFFFF) v = 64'h7FFFFFFF;
      end
      if (!(v == 9 || v == 10 || v == 13 || (v >= 32 && v <= 16'hD7FF) ||
            (v >= 16'hE000 && v <= 16'hFFFD) || (v >= 32'h10000 && v <= 32'h10FFFF))) begin
        exc(1, 11, i);
      end
    end else if (!(s == "lt" || s == "gt" || s == "amp" || s == "apos" || s == "quot")) begin
      exc(1, 10, i);
    end
  endfunction

  // Byte inside a reference; returns 1 when the reference ended
  function void ref_byte(byte unsigned c, int i);
    bit in_value = ref_return == M_VALUE;
    if (in_value) begin
      value.push_back(c);
      vref.push_back(1);
    end
    if (refbuf.size() == 0) begin
      if (!(is_start(c) || c == "#")) begin
        exc(1, 9, i);
        return;
      end
      refbuf.push_back(c);
      return;
    end
    if (refbuf[0] == "#") begin
      if (refbuf.size() == 1) begin
        if (!(is_digit(c) || c == "x")) exc(1, 9, i);
        else refbuf.push_back(c);
        return;
      end
      if (refbuf.size() == 2 && refbuf[1] == "x") begin
        if (!is_hex(c)) exc(1, 9, i);
        else refbuf.push_back(c);
        return;
      end
      if (c == ";") begin
        judge_ref(i);
        mode = ref_return;
        return;
      end
      if (refbuf[1] == "x" ? is_hex(c) : is_digit(c)) refbuf.push_back(c);
      else exc(1, 9, i);
      return;
    end
    if (c == ";") begin
      judge_ref(i);
      mode = ref_return;
      return;
    end
    if (is_name(c)) refbuf.push_back(c);
    else exc(1, 9, i);
  endfunction

  function void start_ref(mode_e ret);
    ref_return = ret;
    refbuf.delete();
    mode = M_REF;
  endfunction

  // Name byte with the length limit
  function bit name_byte(byte unsigned c, int i);
    name.push_back(c);
    if (name.size() > 255) begin
      exc(2, 1, i);
      return 1;
    end
    return 0;
  endfunction

  function void markup(byte unsigned c, int i);
    case (mode)
      M_TEXT: begin
        if (region != 1 && !is_ws(c) && c != "<") begin
          exc(1, 7, i);
          return;
        end
        if (c == "<") begin
          mode = M_LT;
        end else if (c == "&") begin
          start_ref(M_TEXT);
        end else if (c == ">" && brackets >= 2) begin
          exc(1, 8, i);
          return;
        end
        brackets = (c == "]") ? brackets + 1 : 0;
      end
      M_REF:   ref_byte(c, i);
      M_LT: begin
        if (is_start(c)) begin
          if (region == 2) begin
            exc(1, 7, i);
            return;
          end
          region = 1;
          name.delete();
          attrs = 0;
          mode  = M_STAG;
          void'(name_byte(c, i));
        end else if (c == "/") begin
          if (region != 1) begin
            exc(1, 7, i);
            return;
          end
          mode = M_ETAG_START;
        end else if (c == "?") begin
          mode = M_PI_START;
        end else if (c == "!") begin
          mode = M_BANG;
        end else begin
          exc(1, 6, i);
        end
      end
      M_STAG: begin
        if (is_name(c)) begin
          void'(name_byte(c, i));
        end else if (is_ws(c) || c == "/") begin
          event_rec(1, i, 1, 0);
          mode = (c == "/") ? M_EMPTY : M_TAG;
        end else if (c == ">") begin
          event_rec(2, i, 1, 0);
          depth++;
          brackets = 0;
          mode = M_TEXT;
        end else begin
          exc(1, 6, i);
        end
      end
      M_TAG, M_AFTER_VALUE: begin
        if (is_ws(c)) begin
          mode = M_TAG;
        end else if (c == "/") begin
          mode = M_EMPTY;
        end else if (c == ">") begin
          event_rec(5, i, 0, 0);
          depth++;
          brackets = 0;
          mode = M_TEXT;
        end else if (is_start(c) && mode == M_TAG) begin
          attrs++;
          if (attrs > 32) begin
            exc(2, 2, i);
            return;
          end
          name.delete();
          mode = M_ANAME;
          void'(name_byte(c, i));
        end else begin
          exc(1, 6, i);
        end
      end
      M_EMPTY: begin
        if (c == ">") begin
          event_rec(6, i, 0, 0);
          if (depth == 0) region = 2;
          brackets = 0;
          mode = M_TEXT;
        end else begin
          exc(1, 6, i);
        end
      end
      M_ANAME: begin
        if (is_name(c)) begin
          void'(name_byte(c, i));
        end else if (is_ws(c) || c == "=") begin
          event_rec(3, i, 1, 0);
          mode = (c == "=") ? M_AEQ : M_AEQ_WAIT;
        end else begin
          exc(1, 6, i);
        end
      end
      M_AEQ_WAIT: begin
        if (c == "=") mode = M_AEQ;
        else if (!is_ws(c)) exc(1, 6, i);
      end
      M_AEQ: begin
        if (c == 8'h22 || c == 8'h27) begin
          quote = c;
          value.delete();
          vref.delete();
          mode = M_VALUE;
        end else if (!is_ws(c)) begin
          exc(1, 6, i);
        end
      end
      M_VALUE: begin
        if (c == quote) begin
          event_rec(4, i, 0, 1);
          mode = M_AFTER_VALUE;
        end else if (c == "<") begin
          exc(1, 6, i);
        end else if (c == "&") begin
          value.push_back(c);
          vref.push_back(1);
          start_ref(M_VALUE);
        end else begin
          value.push_back(c);
          vref.push_back(0);
        end
      end
      M_ETAG_START: begin
        if (is_start(c)) begin
          name.delete();
          mode = M_ETAG;
          void'(name_byte(c, i));
        end else begin
          exc(1, 6, i);
        end
      end
      M_ETAG: begin
        if (is_name(c)) begin
          void'(name_byte(c, i));
        end else if (is_ws(c) || c == ">") begin
          event_rec(7, i, 1, 0);
          depth--;
          if (depth == 0) region = 2;
          brackets = 0;
          mode = (c == ">") ? M_TEXT : M_ETAG_WS;
        end else begin
          exc(1, 6, i);
        end
      end
      M_ETAG_WS: begin
        if (c == ">") begin
          brackets = 0;
          mode = M_TEXT;
        end else if (!is_ws(c)) exc(1, 6, i);
      end
      M_BANG: begin
        if (c == "-") begin
          mode = M_BANG_DASH;
        end else if (c == "[") begin
          if (region != 1) begin
            exc(1, 7, i);
            return;
          end
          cdata_index = 0;
          mode = M_CDATA_OPEN;
        end else if (c == "D" && region == 0) begin
          exc(1, 4, i);
        end else begin
          exc(1, 6, i);
        end
      end
      M_BANG_DASH: begin
        if (c == "-") begin
          dashes = 0;
          mode   = M_COMMENT;
        end else exc(1, 6, i);
      end
      M_CDATA_OPEN: begin
        string k = "CDATA[";
        if (c != k[cdata_index]) begin
          exc(1, 6, i);
          return;
        end
        cdata_index++;
        if (cdata_index == 6) begin
          brackets = 0;
          mode = M_CDATA;
        end
      end
      M_CDATA: begin
        if (c == ">" && brackets >= 2) begin
          brackets = 0;
          mode = M_TEXT;
        end else begin
          brackets = (c == "]") ? brackets + 1 : 0;
        end
      end
      M_COMMENT: begin
        if (dashes >= 2) begin
          if (c == ">") begin
            brackets = 0;
            mode = M_TEXT;
          end else begin
            exc(1, 14, i);
          end
        end else begin
          dashes = (c == "-") ? dashes + 1 : 0;
        end
      end
      M_PI_START: begin
        if (is_start(c)) begin
          target.delete();
          target.push_back(c);
          target_start = i;
          mode = M_PI_TARGET;
        end else begin
          exc(1, 6, i);
        end
      end
      M_PI_TARGET: begin
        if (is_name(c)) begin
          target.push_back(c);
        end else if (is_ws(c) || c == "?") begin
          if (target.size() == 3 && lower(
                  target[0]
              ) == "x" && lower(
                  target[1]
              ) == "m" && lower(
                  target[2]
              ) == "l" && !(target_start == 2 && target[0] == "x" && target[1] == "m" &&
                            target[2] == "l")) begin
            exc(1, 5, i);
            return;
          end
          pi_question = 0;
          mode = (c == "?") ? M_PI_CLOSE : M_PI_BODY;
        end else begin
          exc(1, 6, i);
        end
      end
      M_PI_CLOSE: begin
        if (c == ">") begin
          brackets = 0;
          mode = M_TEXT;
        end else exc(1, 6, i);
      end
      M_PI_BODY: begin
        if (c == ">" && pi_question) begin
          brackets = 0;
          mode = M_TEXT;
        end
        pi_question = c == "?";
      end
      default: exc(1, 6, i);
    endcase
  endfunction

  // Run one document
  function void run(byte unsigned doc[$], int limit);
    gx_lex_rec r;
    int n = doc.size();
    recs.delete();
    failed = 0;
    mode = M_TEXT;
    region = 0;
    depth = 0;
    brackets = 0;
    need = 0;
    lo = 8'h80;
    hi = 8'hBF;
    cp = 0;
    for (int i = 0; i < n && !failed; i++) begin
      if (i >= limit) begin
        exc(2, 3, i);
      end else if (!encoding(doc[i], i)) begin
        markup(doc[i], i);
      end
    end
    if (!failed && !(mode == M_TEXT && region == 2)) exc(1, 3, n);
    r = new();
    r.ev = 8;
    r.off = n;
    recs.push_back(r);
  endfunction
endclass
