// Shared testbench types

// One location step; name "*" is the wildcard
typedef struct {
  bit    desc;
  string name;
  bit    has_pred;
  string pred_attr;
  string pred_value;
} gx_step_t;

typedef byte unsigned gx_bytes_t[$];

// Result status and codes, as in the interface specification
typedef enum int {
  GX_OK        = 0,
  GX_MALFORMED = 1,
  GX_OVERFLOW  = 2
} gx_status_e;

class gx_query;
  int       id;
  gx_step_t steps[$];

  // Render as XPath text
  function string to_string();
    string s = "";
    foreach (steps[i]) begin
      s = {s, steps[i].desc ? "//" : "/", steps[i].name};
      if (steps[i].has_pred) s = {s, "[@", steps[i].pred_attr, "='", steps[i].pred_value, "']"};
    end
    return s;
  endfunction
endclass

class gx_result;
  int seq;
  int status;
  int field;
  int offset;
  int ids[$];

  function string to_string();
    string s;
    case (status)
      GX_OK: begin
        s = $sformatf("seq %0d OK count %0d ids", seq, field);
        foreach (ids[i]) s = {s, $sformatf(" %0d", ids[i])};
      end
      GX_MALFORMED: s = $sformatf("seq %0d MALFORMED code %0d offset %0d", seq, field, offset);
      default: s = $sformatf("seq %0d OVERFLOW limit %0d offset %0d", seq, field, offset);
    endcase
    return s;
  endfunction

  // Compare everything but the sequence number
  function bit same_as(gx_result other);
    if (status != other.status || field != other.field) return 0;
    if (status != GX_OK) return offset == other.offset;
    if (ids.size() != other.ids.size()) return 0;
    foreach (ids[i]) if (ids[i] != other.ids[i]) return 0;
    return 1;
  endfunction
endclass

// Active-set sizes, answered by the table compiler for the model's ACTIVE check
virtual class gx_active_counter;
  // Next set of one element given the parent's set; returns the set
  pure virtual function void next_set(int parent[$], string elem, string attr_names[$],
                                      string attr_values[$], bit empty, output int next[$]);
  pure virtual function int start_state();
endclass
