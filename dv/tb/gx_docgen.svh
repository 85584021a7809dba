// Document generator

// Seeded generator with the same sequence in every simulator
class gx_rng;
  protected longint unsigned rng_state;

  function new(int unsigned seed);
    rng_state = {32'h9E3779B9 ^ seed, 32'h7F4A7C15 + seed};
    if (rng_state == 0) rng_state = 1;
    repeat (4) void'(next32());
  endfunction

  function int unsigned next32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  // Uniform in 0 to n-1
  function int below(int n);
    if (n <= 1) return 0;
    return int'(next32() % n);
  endfunction

  function int between(int lo, int hi);
    return lo + below(hi - lo + 1);
  endfunction

  function bit chance(int percent);
    return below(100) < percent;
  endfunction

  function string pick(string list[$]);
    return list[below(list.size())];
  endfunction
endclass

// One element of a scanned well-formed document
class gx_doc_elem;
  int    index;
  int    parent;
  int    level;
  string name;
  int    lt;
  int    name_end;
  int    gt;
  bit    empty;
  int    etag_lt;
  int    etag_gt;
  string attr_names[$];
  string attr_values[$];
  int    value_start[$];
  int    value_end[$];
endclass

// Element outline of a well-formed document, for the mutator and the query generator
class gx_doc_scan;
  gx_doc_elem elems    [$];
  int         root_end;

  static function bit is_space(byte unsigned b);
    return b == 8'h20 || b == 8'h09 || b == 8'h0A || b == 8'h0D;
  endfunction

  static function bit is_name_char(byte unsigned b);
    return (b >= "A" && b <= "Z") || (b >= "a" && b <= "z") || b == "_" || b == ":" || b >= 8'h80 ||
           (b >= "0" && b <= "9") || b == "." || b == "-";
  endfunction

  static function string utf8(int cp);
    string s = "";
    if (cp < 'h80) s = string'(cp[7:0]);
    else if (cp < 'h800) s = {string'(8'hC0 | 8'(cp[10:6])), string'(8'h80 | 8'(cp[5:0]))};
    else if (cp < 'h10000)
      s = {
        string'(8'hE0 | 8'(cp[15:12])), string'(8'h80 | 8'(cp[11:6])), string'(8'h80 | 8'(cp[5:0]))
      };
    else
      s = {
        string'(8'hF0 | 8'(cp[20:18])),
        string'(8'h80 | 8'(cp[17:12])),
        string'(8'h80 | 8'(cp[11:6])),
        string'(8'h80 | 8'(cp[5:0]))
      };
    return s;
  endfunction

  // Attribute-value normalization of raw value bytes
  static function string normalize(const ref gx_bytes_t doc, input int lo, input int hi);
    string s = "";
    int i = lo;
    while (i < hi) begin
      byte unsigned b = doc[i];
      if (b == "&") begin
        string ent = "";
        int j = i + 1;
        while (doc[j] != ";") begin
          ent = {ent, string'(doc[j])};
          j++;
        end
        if (ent == "lt") s = {s, "<"};
        else if (ent == "gt") s = {s, ">"};
        else if (ent == "amp") s = {s, "&"};
        else if (ent == "apos") s = {s, "'"};
        else if (ent == "quot") s = {s, "\""};
        else if (ent.len() > 1 && ent[1] == "x")
          s = {s, utf8(ent.substr(2, ent.len() - 1).atohex())};
        else s = {s, utf8(ent.substr(1, ent.len() - 1).atoi())};
        i = j + 1;
      end else if (b == 8'h0D) begin
        s = {s, " "};
        i += (i + 1 < hi && doc[i+1] == 8'h0A) ? 2 : 1;
      end else begin
        s = {s, (b == 8'h09 || b == 8'h0A) ? " " : string'(b)};
        i++;
      end
    end
    return s;
  endfunction

  // Skip from i to just past the first occurrence of the terminator
  static function int skip_past(const ref gx_bytes_t doc, input int i, input string terminator);
    int n = terminator.len();
    while (i + n <= doc.size()) begin
      bit same = 1;
      for (int k = 0; k < n; k++) if (doc[i+k] != terminator[k]) same = 0;
      if (same) return i + n;
      i++;
    end
    return doc.size();
  endfunction

  function void scan(gx_bytes_t doc);
    int open[$];
    int i = 0;
    int n = doc.size();
    elems.delete();
    root_end = -1;
    while (i < n) begin
      if (doc[i] != "<") begin
        i++;
        continue;
      end
      if (i + 3 < n && doc[i+1] == "!" && doc[i+2] == "-") i = skip_past(doc, i + 4, "-->");
      else if (i + 2 < n && doc[i+1] == "!" && doc[i+2] == "[") i = skip_past(doc, i, "]]>");
      else if (i + 1 < n && doc[i+1] == "?") i = skip_past(doc, i, "?>");
      else if (i + 1 < n && doc[i+1] == "!") i = skip_past(doc, i, ">");
      else if (i + 1 < n && doc[i+1] == "/") begin
        gx_doc_elem e = elems[open.pop_back()];
        e.etag_lt = i;
        i = skip_past(doc, i, ">");
        e.etag_gt = i - 1;
        if (open.size() == 0) root_end = i;
      end else begin
        gx_doc_elem e = new();
        e.index  = elems.size();
        e.parent = open.size() > 0 ? open[$] : -1;
        e.level  = open.size() + 1;
        e.lt     = i;
        e.name   = "";
        i++;
        while (i < n && is_name_char(doc[i])) e.name = {e.name, string'(doc[i++])};
        e.name_end = i;
        forever begin
          while (i < n && is_space(doc[i])) i++;
          if (i >= n || doc[i] == ">" || doc[i] == "/") break;
          begin
            string attr = "";
            byte unsigned quote;
            int start;
            while (i < n && is_name_char(doc[i])) attr = {attr, string'(doc[i++])};
            while (i < n && doc[i] != "\"" && doc[i] != "'") i++;
            quote = doc[i];
            start = ++i;
            while (i < n && doc[i] != quote) i++;
            e.attr_names.push_back(attr);
            e.attr_values.push_back(normalize(doc, start, i));
            e.value_start.push_back(start);
            e.value_end.push_back(i);
            i++;
          end
        end
        e.empty = (i < n && doc[i] == "/");
        if (e.empty) i++;
        e.gt = i;
        i++;
        e.etag_lt = -1;
        e.etag_gt = -1;
        elems.push_back(e);
        if (!e.empty) open.push_back(e.index);
        else if (open.size() == 0) root_end = i;
      end
    end
  endfunction

  // Deepest level of any element
  function int max_level();
    int m = 0;
    foreach (elems[k]) if (elems[k].level > m) m = elems[k].level;
    return m;
  endfunction
endclass

class gx_docgen;
  string               vocabulary     [$];
  string               element_names  [$];
  string               attribute_names[$];
  string               values         [$];

  // Set by mutate: whether no build can accept the mutant, and its first changed byte
  bit                  must_fail;
  int                  first_change;

  protected gx_rng     rng;
  protected gx_bytes_t out;
  protected int        elems_left;
  protected string     open_names     [$];
  protected int        level_limit;

  // Payment documents without whitespace between tags
  bit                  compact;

  function new(int unsigned seed);
    rng = new(seed);
    element_names = '{
        "Document",
        "FIToFICstmrCdtTrf",
        "GrpHdr",
        "MsgId",
        "CreDtTm",
        "NbOfTxs",
        "SttlmInf",
        "SttlmMtd",
        "CdtTrfTxInf",
        "PmtId",
        "InstrId",
        "EndToEndId",
        "TxId",
        "IntrBkSttlmAmt",
        "IntrBkSttlmDt",
        "ChrgBr",
        "Dbtr",
        "Cdtr",
        "Nm",
        "PstlAdr",
        "StrtNm",
        "BldgNb",
        "PstCd",
        "TwnNm",
        "Ctry",
        "DbtrAcct",
        "CdtrAcct",
        "Id",
        "IBAN",
        "DbtrAgt",
        "CdtrAgt",
        "FinInstnId",
        "BICFI",
        "RmtInf",
        "Ustrd",
        "Strd",
        "RfrdDocInf",
        "Tp",
        "CdOrPrtry",
        "Cd",
        "Nb",
        "RltdDt",
        "RfrdDocAmt",
        "DuePyblAmt",
        "FICdtTrf",
        "BkToCstmrStmt",
        "Stmt",
        "Ntry",
        "Amt",
        "CdtDbtInd",
        "Sts",
        "BookgDt",
        "Dt",
        "NtryDtls",
        "TxDtls",
        "Bal",
        "FXTradInstr",
        "TradInf",
        "TradDt",
        "TradgSdId",
        "CtrPtySdId",
        "TradAmts",
        "AgrdRate",
        "XchgRate",
        "SplmtryData",
        "Envlp",
        "Cnts",
        "Item",
        "Pr\303\251nom",
        "Stra\303\237e",
        "\345\220\215\345\211\215",
        "x:Ref",
        "_tmp",
        "a.b-c"
    };
    attribute_names = '{
        "Ccy",
        "Dt",
        "Tp",
        "id",
        "lang",
        "xml:lang",
        "Ref",
        "seq",
        "Sts",
        "\303\251tat",
        "v-2"
    };
    values = '{
        "EUR",
        "USD",
        "CHF",
        "GBP",
        "JPY",
        "1",
        "2",
        "BOOK",
        "PDNG",
        "en",
        "de",
        "fr",
        "A&B",
        "x<y",
        "O'Brien",
        "\342\202\254",
        "M\303\274ller",
        "a b",
        "",
        "2026-01-15"
    };
    vocabulary = element_names;
    foreach (attribute_names[k]) vocabulary.push_back(attribute_names[k]);
  endfunction

  // Output helpers
  protected function void put(string s);
    for (int k = 0; k < s.len(); k++) out.push_back(s[k]);
  endfunction

  protected function void put_space();
    case (rng.below(
        6
    ))
      0: put("\t");
      1: put("\n");
      2: put("\015\n");
      3: put("  ");
      default: put(" ");
    endcase
  endfunction

  protected function void put_opt_space();
    if (rng.chance(25)) put_space();
  endfunction

  // Escape a value for a quoted attribute or for text
  protected function string escape(string v, byte unsigned quote);
    string s = "";
    for (int k = 0; k < v.len(); k++) begin
      if (v[k] == "&") s = {s, rng.chance(50) ? "&amp;" : "&#38;"};
      else if (v[k] == "<") s = {s, rng.chance(50) ? "&lt;" : "&#x3C;"};
      else if (v[k] == quote) s = {s, quote == "'" ? "&apos;" : "&quot;"};
      else s = {s, string'(v[k])};
    end
    return s;
  endfunction

  protected function string text_piece(bit in_value, byte unsigned quote);
    case (rng.below(
        24
    ))
      0: return "&lt;";
      1: return "&gt;";
      2: return "&amp;";
      3: return "&apos;";
      4: return "&quot;";
      5: return "&#65;";
      6: return "&#x20AC;";
      7: return "&#x1D11E;";
      8: return in_value ? "&#10;" : "\n";
      9: return "\303\251";
      10: return "\342\202\254";
      11: return "\360\235\204\236";
      12: return "\344\270\255";
      13: return ">";
      14: return (in_value && quote == "\"") ? "'" : "\"";
      15: return (in_value && quote == "'") ? "\"" : "'";
      16: return "] ";
      17: return in_value ? "\t" : "  ";
      18: return in_value ? "\015\n" : "\n";
      19: return "&#xA0;";
      default: return (rng.chance(50)) ? "x" : string'(8'(rng.between("a", "z")));
    endcase
  endfunction

  protected function void put_text(int pieces);
    repeat (pieces) put(text_piece(0, 0));
  endfunction

  protected function void put_value(byte unsigned quote);
    if (rng.chance(40)) put(escape(rng.pick(values), quote));
    else repeat (rng.between(0, 8)) put(text_piece(1, quote));
  endfunction

  protected function void put_comment();
    put("<!--");
    repeat (rng.between(
        0, 6
    )) begin
      case (rng.below(
          6
      ))
        0: put("-x");
        1: put("<&>");
        2: put(" \303\251 ");
        default: put("note");
      endcase
    end
    put("-->");
  endfunction

  protected function void put_pi();
    string targets[$] = '{"proc", "xml-stylesheet", "app:hint", "pi-x", "xmlx", "XMLdata"};
    put("<?");
    put(rng.pick(targets));
    if (rng.chance(70)) begin
      put_space();
      repeat (rng.between(
          0, 5
      )) begin
        case (rng.below(
            4
        ))
          0: put("?x");
          1: put("a=\"b\" >");
          default: put("data ");
        endcase
      end
    end
    put("?>");
  endfunction

  protected function void put_cdata();
    put("<![CDATA[");
    repeat (rng.between(
        0, 5
    )) begin
      case (rng.below(
          5
      ))
        0: put("<b>&amp;");
        1: put("]x");
        2: put("\342\202\254");
        default: put("raw text");
      endcase
    end
    put("]]>");
  endfunction

  protected function void put_misc();
    repeat (rng.between(
        0, 2
    )) begin
      case (rng.below(
          3
      ))
        0: put_comment();
        1: put_pi();
        default: put_space();
      endcase
      if (rng.chance(50)) put("\n");
    end
  endfunction

  protected function void put_attributes(int most);
    string used[$];
    repeat (rng.between(
        0, most
    )) begin
      string name = rng.pick(attribute_names);
      byte unsigned quote = rng.chance(50) ? "\"" : "'";
      bit seen = 0;
      foreach (used[k]) if (used[k] == name) seen = 1;
      if (seen) continue;
      used.push_back(name);
      put_space();
      put(name);
      put_opt_space();
      put("=");
      put_opt_space();
      out.push_back(quote);
      put_value(quote);
      out.push_back(quote);
    end
  endfunction

  protected function void random_element(int level);
    string name = rng.pick(element_names);
    elems_left--;
    put("<");
    put(name);
    put_attributes(4);
    put_opt_space();
    if (rng.chance(20)) begin
      put("/>");
      return;
    end
    put(">");
    if (level < level_limit && elems_left > 0) begin
      // The root takes children until the element budget is spent
      int pieces = rng.between(0, 5);
      for (int k = 0; k < pieces || (level == 1 && elems_left > 0); k++) begin
        case (rng.below(
            8
        ))
          0: put_comment();
          1: put_pi();
          2: put_cdata();
          3: put_text(rng.between(1, 6));
          default: if (level < level_limit && elems_left > 0) random_element(level + 1);
        endcase
      end
    end else if (rng.chance(70)) begin
      put_text(rng.between(1, 6));
    end
    put("</");
    put(name);
    put_opt_space();
    put(">");
  endfunction

  function gx_bytes_t random_doc(int max_depth, int max_elems);
    out.delete();
    level_limit = max_depth < 1 ? 1 : max_depth;
    elems_left  = max_elems < 1 ? 1 : max_elems;
    if (rng.chance(60)) begin
      put(rng.chance(50) ? "<?xml version=\"1.0\" encoding=\"UTF-8\"?>" : "<?xml version='1.0'?>");
      if (rng.chance(70)) put("\n");
    end
    put_misc();
    random_element(1);
    put_misc();
    if (rng.chance(50)) put("\n");
    return out;
  endfunction

  // Payment documents, one indented line per element unless compact
  protected function void newline();
    if (compact) return;
    if (rng.chance(5)) put("\015\n");
    else put("\n");
    for (int k = 0; k < open_names.size(); k++) put(rng.chance(2) ? "\t" : "  ");
  endfunction

  protected function bit open(string name, string attrs = "");
    if (open_names.size() >= level_limit) return 0;
    newline();
    put({"<", name, attrs, ">"});
    open_names.push_back(name);
    return 1;
  endfunction

  protected function void close();
    string name = open_names.pop_back();
    newline();
    put({"</", name, rng.chance(5) ? " " : "", ">"});
  endfunction

  protected function void leaf(string name, string text, string attrs = "");
    if (open_names.size() >= level_limit) return;
    newline();
    put({"<", name, attrs, ">", text, "</", name, ">"});
  endfunction

  protected function void empty_leaf(string name, string attrs);
    if (open_names.size() >= level_limit) return;
    newline();
    put({"<", name, attrs, rng.chance(20) ? " />" : "/>"});
  endfunction

  protected function void comment_line(string text);
    newline();
    put({"<!-- ", text, " -->"});
  endfunction

  // Bytes that close_all writes for the elements still open
  protected function int tail_bytes();
    int n = compact ? 0 : 1;
    foreach (open_names[k]) n += (compact ? 0 : 1 + 2 * k) + 3 + open_names[k].len();
    return n;
  endfunction

  // Close every open element with fixed indentation, so that tail_bytes is exact
  protected function void close_all();
    while (open_names.size() > 0) begin
      string name = open_names.pop_back();
      if (!compact) begin
        put("\n");
        repeat (open_names.size()) put("  ");
      end
      put({"</", name, ">"});
    end
    if (!compact) put("\n");
  endfunction

  protected function string digits(int count);
    string s = "";
    repeat (count) s = {s, string'(8'(rng.between("0", "9")))};
    return s;
  endfunction

  protected function string amount();
    return $sformatf("%0d.%02d", rng.between(1, 250000), rng.between(0, 99));
  endfunction

  // An attribute with the usual quoting and spacing, written now and then with a character
  // reference that normalizes to the same value
  protected function string attribute(string name, string value);
    string v = value;
    if (rng.chance(3) && v.len() > 0) v = $sformatf("&#x%0X;%s", v[0], v.substr(1, v.len() - 1));
    if (rng.chance(10)) return {" ", name, " = '", v, "'"};
    return {" ", name, "=\"", v, "\""};
  endfunction

  protected function string currency_code();
    string list[$] = '{"EUR", "EUR", "EUR", "USD", "CHF", "GBP", "JPY", "SEK"};
    return rng.pick(list);
  endfunction

  protected function string currency();
    return attribute("Ccy", currency_code());
  endfunction

  protected function string language();
    string list[$] = '{"en", "en", "de", "fr", "it", "en-GB", "de-CH"};
    return attribute("xml:lang", rng.pick(list));
  endfunction

  protected function string party_name();
    string list[$] = '{
        "Smith &amp; Sons Ltd",
        "M&#xFC;ller GmbH",
        "O&apos;Brien Trading",
        "M\303\274ller AG",
        "Soci\303\251t\303\251 G\303\251n\303\251rale",
        "&#x6771;&#x4EAC; Bank",
        "Acme Corp",
        "Banco &quot;Central&quot;",
        "Nordic Pulp &amp; Paper"
    };
    return rng.pick(list);
  endfunction

  protected function string date();
    return $sformatf("2026-%02d-%02d", rng.between(1, 12), rng.between(1, 28));
  endfunction

  protected function string bic();
    string banks[$] = '{"COBADEFF", "DEUTDEFF", "BNPAFRPP", "UBSWCHZH", "BARCGB22", "NDEADKKK"};
    return {rng.pick(banks), rng.chance(50) ? "XXX" : digits(3)};
  endfunction

  protected function string remittance_text();
    if (rng.chance(4)) return {"<![CDATA[Invoice ", digits(6), " <paid> & settled]]>"};
    return {
      rng.chance(50) ? "Invoice " : "Rechnung ",
      digits(6),
      " &amp; credit note ",
      rng.chance(30) ? "&#x2116; " : "",
      digits(3)
    };
  endfunction

  protected function void postal_address();
    string towns[$] = '{
        "Frankfurt am Main",
        "Z\303\274rich",
        "Paris",
        "Milano",
        "K\303\270benhavn"
    };
    string countries[$] = '{"DE", "CH", "FR", "IT", "DK"};
    if (!open("PstlAdr")) return;
    leaf("StrtNm", rng.chance(50) ? "Hauptstra\303\237e" : "Rue de la Paix");
    leaf("BldgNb", $sformatf("%0d", rng.between(1, 200)));
    leaf("PstCd", digits(5));
    leaf("TwnNm", rng.pick(towns));
    leaf("Ctry", rng.pick(countries));
    close();
  endfunction

  protected function void organisation_id();
    string schemes[$] = '{"LEI", "BIC", "TXID", "CUST"};
    if (!open("Id")) return;
    if (open("OrgId")) begin
      if (open("Othr")) begin
        leaf("Id", {"529900", digits(12)}, attribute("SchmeNm", rng.pick(schemes)));
        close();
      end
      close();
    end
    close();
  endfunction

  protected function void party(string role, bit institution);
    if (!open(role)) return;
    if (institution) begin
      if (open("FinInstnId")) begin
        leaf("BICFI", bic());
        if (rng.chance(30)) leaf("LEI", {"529900", digits(14)});
        close();
      end
    end else begin
      leaf("Nm", party_name());
      if (rng.chance(70)) postal_address();
      if (rng.chance(50)) organisation_id();
    end
    close();
  endfunction

  protected function void account(string role);
    string schemes[$] = '{"BBAN", "CUID", "UPIC"};
    if (!open(role)) return;
    if (open("Id")) begin
      if (rng.chance(70)) begin
        leaf("IBAN", {"DE", digits(20)});
      end else if (open("Othr")) begin
        leaf("Id", digits(12), attribute("SchmeNm", rng.pick(schemes)));
        close();
      end
      close();
    end
    if (rng.chance(40)) leaf("Ccy", currency_code());
    close();
  endfunction

  protected function void agent(string role);
    if (!open(role)) return;
    if (open("FinInstnId")) begin
      leaf("BICFI", bic());
      close();
    end
    close();
  endfunction

  protected function void supplementary();
    int extra = rng.between(1, 6);
    int opened = 0;
    if (!open("SplmtryData", attribute("PlcAndNm", "Cnts"))) return;
    opened++;
    for (int k = 0; k < extra; k++) begin
      if (!open(k % 2 == 0 ? "Envlp" : "Cnts")) break;
      opened++;
    end
    leaf("Item", "&#x2713; checked", rng.chance(50) ? attribute("Tp", "CHK") : "");
    repeat (opened) close();
  endfunction

  protected function void remittance();
    if (!open("RmtInf")) return;
    if (rng.chance(40)) leaf("Ustrd", remittance_text(), language());
    else if (open("Strd")) begin
      if (open("RfrdDocInf")) begin
        if (open("Tp")) begin
          if (open("CdOrPrtry")) begin
            leaf("Cd", rng.chance(70) ? "CINV" : "CREN");
            close();
          end
          close();
        end
        leaf("Nb", {"INV-", digits(6)});
        leaf("RltdDt", date());
        close();
      end
      if (open("RfrdDocAmt")) begin
        leaf("DuePyblAmt", amount(), currency());
        if (rng.chance(30)) leaf("RmtdAmt", amount(), currency());
        close();
      end
      if (rng.chance(30)) leaf("AddtlRmtInf", remittance_text(), language());
      close();
    end
    close();
  endfunction

  protected function void group_header(int count);
    if (!open("GrpHdr")) return;
    leaf("MsgId", {"MSG", digits(10)});
    leaf("CreDtTm", {date(), "T09:30:00"});
    leaf("NbOfTxs", $sformatf("%0d", count));
    if (rng.chance(50)) leaf("TtlIntrBkSttlmAmt", amount(), currency());
    if (open("SttlmInf")) begin
      leaf("SttlmMtd", rng.chance(50) ? "CLRG" : "INDA");
      if (rng.chance(40) && open("ClrSys")) begin
        leaf("Cd", rng.chance(50) ? "TGT" : "EBA");
        close();
      end
      close();
    end
    close();
  endfunction

  protected function void credit_transfer(bit institution);
    if (!open("CdtTrfTxInf")) return;
    if (rng.chance(20)) comment_line({"transaction ", digits(4)});
    if (open("PmtId")) begin
      leaf("InstrId", {"INSTR", digits(8)});
      leaf("EndToEndId", {"E2E-", digits(10)});
      leaf("TxId", {"TX", digits(12)});
      if (rng.chance(30))
        leaf("UETR", {digits(8), "-", digits(4), "-4", digits(3), "-a", digits(3), "-", digits(12)
             });
      close();
    end
    leaf("IntrBkSttlmAmt", amount(), currency());
    leaf("IntrBkSttlmDt", date());
    if (rng.chance(30)) leaf("InstdAmt", amount(), currency());
    leaf("ChrgBr", rng.chance(80) ? "SLEV" : "SHAR");
    agent("DbtrAgt");
    party("Dbtr", institution);
    if (!institution) account("DbtrAcct");
    agent("CdtrAgt");
    party("Cdtr", institution);
    if (!institution) account("CdtrAcct");
    if (rng.chance(80)) remittance();
    if (rng.chance(25)) supplementary();
    close();
  endfunction

  protected function void statement_entry();
    if (!open("Ntry", rng.chance(30) ? attribute("Sts", "BOOK") : "")) return;
    leaf("NtryRef", digits(8));
    leaf("Amt", amount(), currency());
    leaf("CdtDbtInd", rng.chance(50) ? "CRDT" : "DBIT");
    if (open("Sts")) begin
      leaf("Cd", rng.chance(90) ? "BOOK" : "PDNG");
      close();
    end
    if (open("BookgDt")) begin
      leaf("Dt", date());
      close();
    end
    if (open("ValDt")) begin
      leaf("Dt", date());
      close();
    end
    if (open("NtryDtls")) begin
      if (open("TxDtls")) begin
        if (open("Refs")) begin
          leaf("EndToEndId", {"E2E-", digits(10)});
          leaf("AcctSvcrRef", {"ASR", digits(9)});
          close();
        end
        if (open("AmtDtls")) begin
          if (open("TxAmt")) begin
            leaf("Amt", amount(), currency());
            close();
          end
          close();
        end
        if (open("RltdPties")) begin
          party("Dbtr", 0);
          account("DbtrAcct");
          close();
        end
        remittance();
        close();
      end
      close();
    end
    if (rng.chance(20)) leaf("AddtlNtryInf", remittance_text(), language());
    close();
  endfunction

  protected function void status_report_item();
    string reasons[$] = '{"AC01", "AC04", "AM04", "MS03", "NARR"};
    string status = rng.chance(80) ? "ACSC" : "RJCT";
    if (!open("TxInfAndSts")) return;
    leaf("StsId", {"STS", digits(8)});
    leaf("OrgnlEndToEndId", {"E2E-", digits(10)});
    leaf("OrgnlTxId", {"TX", digits(12)});
    leaf("TxSts", status);
    if (status == "RJCT" && open("StsRsnInf")) begin
      if (open("Rsn")) begin
        leaf("Cd", rng.pick(reasons));
        close();
      end
      leaf("AddtlInf", remittance_text(), language());
      close();
    end
    leaf("AccptncDtTm", {date(), "T10:15:00"});
    if (open("OrgnlTxRef")) begin
      leaf("IntrBkSttlmAmt", amount(), currency());
      leaf("IntrBkSttlmDt", date());
      if (open("SttlmInf")) begin
        leaf("SttlmMtd", "CLRG");
        close();
      end
      remittance();
      agent("DbtrAgt");
      party("Dbtr", 0);
      agent("CdtrAgt");
      party("Cdtr", 0);
      close();
    end
    close();
  endfunction

  protected function void trade_instruction();
    if (!open("TradInf")) return;
    leaf("TradDt", date());
    leaf("MsgId", {"FX", digits(8)});
    if (open("TradgSdId")) begin
      party("Dbtr", 1);
      close();
    end
    if (open("CtrPtySdId")) begin
      party("Cdtr", 1);
      close();
    end
    if (open("TradAmts")) begin
      leaf("Amt", amount(), currency());
      leaf("AgrdRate", $sformatf("1.%04d", rng.between(0, 9999)));
      if (rng.chance(50)) leaf("SttlmAmt", amount(), currency());
      close();
    end
    close();
  endfunction

  // FpML-shaped trade confirmation
  protected function void fpml_amount(string name);
    if (!open(name)) return;
    leaf("currency", currency_code(), attribute("currencyScheme", "iso4217"));
    leaf("amount", amount());
    close();
  endfunction

  protected function void fpml_trade();
    string parties[2] = '{"party1", "party2"};
    if (!open("trade")) return;
    if (rng.chance(15)) comment_line({"trade ", digits(5)});
    if (open("tradeHeader")) begin
      foreach (parties[p]) begin
        if (open("partyTradeIdentifier")) begin
          empty_leaf("partyReference", attribute("href", parties[p]));
          leaf("tradeId", {"TW", digits(6)}, attribute(
               "tradeIdScheme", rng.chance(50) ? "trade-id" : "http://fx.example/trade-id"));
          close();
        end
      end
      leaf("tradeDate", date());
      close();
    end
    if (open("fxSingleLeg")) begin
      for (int leg = 1; leg <= 2; leg++) begin
        if (open($sformatf("exchangedCurrency%0d", leg))) begin
          empty_leaf("payerPartyReference", attribute("href", parties[leg-1]));
          empty_leaf("receiverPartyReference", attribute("href", parties[2-leg]));
          fpml_amount("paymentAmount");
          close();
        end
      end
      leaf("valueDate", date());
      if (open("exchangeRate")) begin
        if (open("quotedCurrencyPair")) begin
          leaf("currency1", currency_code());
          leaf("currency2", currency_code());
          leaf("quoteBasis", "Currency2PerCurrency1");
          close();
        end
        leaf("rate", $sformatf("1.%04d", rng.between(0, 9999)));
        close();
      end
      close();
    end
    close();
  endfunction

  protected function void fpml_parties();
    for (int p = 1; p <= 2; p++) begin
      if (open("party", attribute("id", $sformatf("party%0d", p)))) begin
        leaf("partyId", bic(), attribute("partyIdScheme", "BIC"));
        leaf("partyName", party_name(), rng.chance(30) ? language() : "");
        close();
      end
    end
  endfunction

  protected function void payment_item(int kind);
    case (kind)
      0: credit_transfer(0);
      1: credit_transfer(1);
      2: statement_entry();
      3: trade_instruction();
      4: status_report_item();
      default: fpml_trade();
    endcase
  endfunction

  // A document of one kind: customer and institution credit transfers, a statement, an FX
  // trade instruction, a payment status report or a trade confirmation
  function gx_bytes_t payment_doc(int min_bytes, int max_bytes, int max_depth);
    string kinds[6] = '{
        "FIToFICstmrCdtTrf",
        "FICdtTrf",
        "BkToCstmrStmt",
        "FXTradInstr",
        "FIToFIPmtStsRpt",
        "requestConfirmation"
    };
    string schemas[5] = '{
        "pacs.008.001.08",
        "pacs.009.001.08",
        "camt.053.001.08",
        "fxtr.014.001.05",
        "pacs.002.001.10"
    };
    int kind = rng.below(6);
    int goal;
    int reserve = 0;
    int items = 0;
    out.delete();
    open_names.delete();
    level_limit = max_depth < 3 ? 3 : max_depth;
    if (max_bytes < min_bytes) max_bytes = min_bytes;
    goal = rng.between(min_bytes, max_bytes);

    put("<?xml version=\"1.0\" encoding=\"UTF-8\"?>");
    if (rng.chance(30)) put(compact ? "<!-- generated payment message -->" :
                                      "\n<!-- generated payment message -->");
    if (kind == 5) begin
      void'(open(
          kinds[kind],
          {
            " xmlns=\"http://www.fpml.org/FpML-5/confirmation\"", attribute("fpmlVersion", "5-12")
          }
      ));
      if (open("header")) begin
        leaf("messageId", {"CONF", digits(8)}, attribute("messageIdScheme", "msg-id"));
        leaf("sentBy", bic(), attribute("messageAddressScheme", "BIC"));
        leaf("sendTo", bic(), attribute("messageAddressScheme", "BIC"));
        leaf("creationTimestamp", {date(), "T08:00:00Z"});
        close();
      end
      leaf("isCorrection", "false");
      leaf("correlationId", {"CORR", digits(6)}, attribute("correlationIdScheme", "corr-id"));
      leaf("sequenceNumber", "1");

      // Room for the two party blocks written after the trades
      reserve = 400;
    end else begin
      void'(open("Document", {" xmlns=\"urn:iso:std:iso:20022:tech:xsd:", schemas[kind], "\""}));
      void'(open(kinds[kind]));
      group_header(rng.between(1, 9));
      if (kind == 4 && open("OrgnlGrpInfAndSts")) begin
        leaf("OrgnlMsgId", {"MSG", digits(10)});
        leaf("OrgnlMsgNmId", "pacs.008.001.08");
        leaf("GrpSts", rng.chance(80) ? "PART" : "ACCP");
        close();
      end
      if (kind == 2 && open("Stmt")) begin
        leaf("Id", {"STMT", digits(6)});
        leaf("ElctrncSeqNb", $sformatf("%0d", rng.between(1, 400)));
        if (open("Acct")) begin
          if (open("Id")) begin
            leaf("IBAN", {"CH", digits(19)});
            close();
          end
          leaf("Ccy", currency_code());
          close();
        end
        for (int b = 0; b < 2; b++) begin
          if (open("Bal")) begin
            if (open("Tp")) begin
              if (open("CdOrPrtry")) begin
                leaf("Cd", b == 0 ? "OPBD" : "CLBD");
                close();
              end
              close();
            end
            leaf("Amt", amount(), currency());
            leaf("CdtDbtInd", "CRDT");
            if (open("Dt")) begin
              leaf("Dt", date());
              close();
            end
            close();
          end
        end
      end
    end

    // Add items while they fit under the ceiling
    while (out.size() + tail_bytes() + reserve < goal || items == 0) begin
      int mark = out.size();
      payment_item(kind);
      items++;
      if (out.size() == mark) break;
      if (out.size() + tail_bytes() + reserve > max_bytes && items > 1) begin
        while (out.size() > mark) void'(out.pop_back());
        break;
      end
    end
    if (kind == 5) begin
      while (open_names.size() > 1) close();
      fpml_parties();
    end

    // Pad up to the floor with a comment
    if (out.size() + tail_bytes() < min_bytes) begin
      int gap = min_bytes - out.size() - tail_bytes();

      // Pad a compact document with a comment alone, a few bytes past the floor if need be
      if (compact && gap < 8) gap = 8;
      if (gap >= 8) begin
        put("<!--");
        repeat (gap - 7) put(" ");
        put("-->");
      end else repeat (gap) put(" ");
    end
    close_all();
    return out;
  endfunction

  // Mutation helpers
  protected function gx_bytes_t splice(gx_bytes_t doc, int pos, int remove, string insert);
    gx_bytes_t r;
    for (int k = 0; k < pos; k++) r.push_back(doc[k]);
    for (int k = 0; k < insert.len(); k++) r.push_back(insert[k]);
    for (int k = pos + remove; k < doc.size(); k++) r.push_back(doc[k]);
    first_change = pos;
    return r;
  endfunction

  protected function string long_name(int length);
    string s = "L";
    while (s.len() < length) s = {s, string'(8'(rng.between("a", "z")))};
    return s;
  endfunction

  // A point inside the content of a non-empty element
  protected function int content_point(gx_doc_scan scan);
    int candidates[$];
    foreach (scan.elems[k]) if (!scan.elems[k].empty) candidates.push_back(scan.elems[k].gt + 1);
    if (candidates.size() == 0) return -1;
    return candidates[rng.below(candidates.size())];
  endfunction

  protected function string bad_utf8(output string kind);
    case (rng.below(
        10
    ))
      0: begin
        kind = "stray continuation";
        return string'(8'(rng.between('h80, 'hBF)));
      end
      1: begin
        kind = "lead C0 or C1";
        return {string'(8'(rng.between('hC0, 'hC1))), "\201"};
      end
      2: begin
        kind = "lead F5 to FF";
        return string'(8'(rng.between('hF5, 'hFF)));
      end
      3: begin
        kind = "lead without continuation";
        return "\303A";
      end
      4: begin
        kind = "overlong three-byte";
        return "\340\200\200";
      end
      5: begin
        kind = "overlong four-byte";
        return "\360\200\200\200";
      end
      6: begin
        kind = "surrogate";
        return "\355\240\200";
      end
      7: begin
        kind = "above U+10FFFF";
        return "\364\220\200\200";
      end
      8: begin
        kind = "U+FFFE";
        return "\357\277\276";
      end
      default: begin
        kind = "U+FFFF";
        return "\357\277\277";
      end
    endcase
  endfunction

  function gx_bytes_t mutate(gx_bytes_t doc, output string how);
    gx_doc_scan scan = new();
    gx_doc_elem e;
    int n = doc.size();
    int pos;
    scan.scan(doc);
    must_fail = 1;
    first_change = 0;
    if (n == 0 || scan.elems.size() == 0) begin
      how = "empty document";
      return doc;
    end
    e = scan.elems[rng.below(scan.elems.size())];

    case (rng.below(
        18
    ))
      0: begin
        pos = rng.below(n);
        how = $sformatf("truncate to %0d bytes", pos);
        must_fail = 0;
        return splice(doc, pos, n - pos, "");
      end
      1: begin
        byte unsigned b;
        pos = rng.below(n);
        b = rng.chance(50) ? (doc[pos] ^ (8'h01 << rng.below(8))) : 8'(rng.below(256));
        how = $sformatf("byte %0d from 0x%02x to 0x%02x", pos, doc[pos], b);
        must_fail = 0;
        first_change = pos;
        doc[pos] = b;
        return doc;
      end
      2: begin
        foreach (scan.elems[k]) if (!scan.elems[k].empty && rng.chance(50)) e = scan.elems[k];
        if (e.empty) e = scan.elems[0];
        if (e.empty) begin
          how = $sformatf("end tag added after root <%s/>", e.name);
          return splice(doc, e.gt + 1, 0, {"</", e.name, ">"});
        end
        how = $sformatf("end tag of %s at %0d dropped", e.name, e.etag_lt);
        return splice(doc, e.etag_lt, e.etag_gt + 1 - e.etag_lt, "");
      end
      3: begin
        pos = content_point(scan);
        if (pos < 0) pos = scan.elems[0].gt;
        how = $sformatf("stray end tag at %0d", pos);
        return splice(doc, pos, 0, "</NoSuchElement>");
      end
      4: begin
        foreach (scan.elems[k]) if (!scan.elems[k].empty && rng.chance(50)) e = scan.elems[k];
        if (e.empty) begin
          how = $sformatf("empty element %s at %0d renamed", e.name, e.lt);
          must_fail = 0;
          return splice(doc, e.lt + 1, 0, "Q");
        end
        how = $sformatf("end tag of %s at %0d renamed", e.name, e.etag_lt);
        return splice(doc, e.etag_lt + 2, 0, "Q");
      end
      5: begin
        string name = long_name(rng.between(256, 300));
        how = $sformatf("element name of %0d bytes at %0d", name.len(), e.lt + 1);
        return splice(doc, e.lt + 1, e.name.len(), name);
      end
      6: begin
        string name = long_name(rng.between(256, 300));
        how = $sformatf("attribute name of %0d bytes at %0d", name.len(), e.name_end);
        return splice(doc, e.name_end, 0, {" ", name, "='1'"});
      end
      7: begin
        int levels = rng.chance(50) ? rng.between(65, 70) : rng.between(257, 262);
        string open_tags = "";
        string close_tags = "";
        repeat (levels) begin
          open_tags  = {open_tags, "<d>"};
          close_tags = {close_tags, "</d>"};
        end
        pos = content_point(scan);
        if (pos < 0) begin
          pos = scan.elems[0].lt;
          how = $sformatf("%0d levels around the root", levels);
          must_fail = levels > 256;
          doc = splice(doc, scan.root_end, 0, close_tags);
          return splice(doc, pos, 0, open_tags);
        end
        how = $sformatf("%0d nested levels at %0d", levels, pos);
        must_fail = levels > 256;
        return splice(doc, pos, 0, {open_tags, close_tags});
      end
      8: begin
        string kind;
        string bytes = bad_utf8(kind);
        if (e.value_start.size() > 0 && rng.chance(40)) pos = e.value_start[0];
        else pos = content_point(scan);
        if (pos < 0) pos = e.lt + 1;
        how = $sformatf("bad UTF-8 (%s) at %0d", kind, pos);
        return splice(doc, pos, 0, bytes);
      end
      9: begin
        how = $sformatf("DOCTYPE at %0d", scan.elems[0].lt);
        return splice(doc, scan.elems[0].lt, 0, "<!DOCTYPE Document>");
      end
      10: begin
        int count = rng.between(33 - e.attr_names.size(), 40 - e.attr_names.size());
        string attrs = "";
        for (int k = 0; k < count; k++) attrs = {attrs, $sformatf(" n%0d='%0d'", k, k)};
        how = $sformatf("%0d attributes at %0d", count + e.attr_names.size(), e.name_end);
        return splice(doc, e.name_end, 0, attrs);
      end
      11: begin
        if (e.attr_names.size() > 0) begin
          how = $sformatf("attribute %s repeated at %0d", e.attr_names[0], e.name_end);
          return splice(doc, e.name_end, 0, {" ", e.attr_names[0], "='dup'"});
        end
        how = $sformatf("attribute dup repeated at %0d", e.name_end);
        return splice(doc, e.name_end, 0, " dup='1' dup='2'");
      end
      12: begin
        string refs[$] = '{
            "&nbsp;",
            "&#0;",
            "&#xD800;",
            "&#x110000;",
            "& x",
            "&#;",
            "&#xg;",
            "&am p;",
            "&#65x;",
            "&#X41;",
            "&#xFFFE;",
            "&lt"
        };
        string reference = rng.pick(refs);
        if (e.value_start.size() > 0 && rng.chance(40)) pos = e.value_start[0];
        else pos = content_point(scan);
        if (pos < 0) pos = e.lt;
        how = $sformatf("reference %s at %0d", reference, pos);
        return splice(doc, pos, 0, reference);
      end
      13: begin
        byte unsigned controls[$] = '{8'h00, 8'h01, 8'h08, 8'h0B, 8'h0C, 8'h0E, 8'h1F};
        byte unsigned c = controls[rng.below(controls.size())];
        pos = rng.between(e.lt + 1, e.gt);
        how = $sformatf("control byte 0x%02x at %0d", c, pos);
        first_change = pos;
        doc.insert(pos, c);
        return doc;
      end
      14: begin
        pos = content_point(scan);
        if (pos < 0) pos = scan.elems[0].lt;
        how = $sformatf("]]> in text at %0d", pos);
        return splice(doc, pos, 0, "a]]>b");
      end
      15: begin
        pos = content_point(scan);
        if (pos < 0) pos = scan.root_end;
        how = $sformatf("comment with -- at %0d", pos);
        return splice(doc, pos, 0, rng.chance(50) ? "<!-- a -- b -->" : "<!-- a --->");
      end
      16: begin
        if (rng.chance(50)) pos = content_point(scan);
        else pos = scan.root_end;
        if (pos < 0) pos = scan.root_end;
        how = $sformatf("XML declaration at %0d", pos);
        return splice(doc, pos, 0, rng.chance(50) ? "<?xml version=\"1.0\"?>" : "<?XmL?>");
      end
      default: begin
        string extras[$] = '{"text", "<Second/>", "&amp;", "<![CDATA[x]]>", "</Document>"};
        string extra = rng.pick(extras);
        how = $sformatf("%s after the root at %0d", extra, scan.root_end);
        return splice(doc, scan.root_end, 0, extra);
      end
    endcase
  endfunction
endclass
