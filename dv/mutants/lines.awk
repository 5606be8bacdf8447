# Candidate faults of one RTL file as class, unit, file, line, operator, old, new, test

function mask_assign(s,    i, n, c, two, prev, depth, out) {
  # Hide the statement's own assignment so that only comparisons are seen as <=
  n = length(s)
  depth = 0
  out = ""
  for (i = 1; i <= n; i++) {
    c = substr(s, i, 1)
    if (index("([{", c)) depth++
    if (index(")]}", c)) depth--
    if (depth == 0 && !assigned) {
      two = substr(s, i, 2)
      prev = i > 1 ? substr(s, i - 1, 1) : ""
      if (two == "<=" && prev != "<") {
        out = out "\001\001"; lhs = substr(s, 1, i - 1); assigned = 1; i++; continue
      }
      if (c == "=" && substr(s, i + 1, 1) != "=" && prev !~ /[=!<>]/) {
        out = out "\001"; lhs = substr(s, 1, i - 1); assigned = 1; continue
      }
    }
    out = out c
  }
  return out
}

function mask_casts(s,    p, q, depth, c, fill) {
  # Hide size casts such as (W + 1)'(x), whose operators only set a width
  while ((p = index(s, ")'("))) {
    depth = 0
    for (q = p; q > 1; q--) {
      c = substr(s, q, 1)
      if (c == ")") depth++
      if (c == "(" && --depth == 0) break
    }
    fill = ""
    while (length(fill) < p - q + 1) fill = fill "\002"
    s = substr(s, 1, q - 1) fill substr(s, p + 1)
  }
  return s
}

function closing(s, p,    depth, c) {
  # Position of the bracket that closes the one at p
  depth = 0
  for (; p <= length(s); p++) {
    c = substr(s, p, 1)
    if (index("([{", c)) depth++
    if (index(")]}", c) && --depth == 0) return p
  }
  return 0
}

function term_end(s, p,    depth, c) {
  # End of the operand that starts at p
  depth = 0
  for (; p <= length(s); p++) {
    c = substr(s, p, 1)
    if (index("([{", c)) depth++
    if (index(")]}", c) && --depth < 0) return p
    if (depth == 0 && (c ~ /[;,?:]/ || substr(s, p, 4) == " && " || substr(s, p, 4) == " || ")) return p
  }
  return p
}

function flip_bit0(number) {
  return number % 2 ? number - 1 : number + 1
}

function add(name, at, width, text) {
  # Record a fault that replaces width characters at position at
  if (!at) return
  faults++
  fault_name[faults] = name
  fault_text[faults] = substr(line, 1, at - 1) text substr(line, at + width)
}

function swap(name, from, to) {
  add(name, index(masked, from), length(from), to)
}

function faults_of(    at, end, number) {
  faults = 0
  swap("eq_to_ne", " == ", " != ")
  swap("ne_to_eq", " != ", " == ")
  swap("and_to_or", " && ", " || ")
  swap("or_to_and", " || ", " && ")
  swap("lt_to_le", " < ", " <= ")
  swap("le_to_lt", " <= ", " < ")
  swap("gt_to_ge", " > ", " >= ")
  swap("ge_to_gt", " >= ", " > ")

  if (match(masked, /(^|[^A-Za-z0-9_])if \(/)) {
    at = RSTART + RLENGTH - 1
    end = closing(masked, at)
    if (end) add("negate_condition", at, end - at + 1, "(!" substr(line, at, end - at + 1) ")")
  }
  if (match(masked, /![A-Za-z_(]/)) add("drop_not", RSTART, 1, "")
  if ((at = index(masked, " && "))) add("drop_and_term", at, term_end(masked, at + 4) - at, "")
  if ((at = index(masked, " || "))) add("drop_or_term", at, term_end(masked, at + 4) - at, "")

  swap("inc_to_dec", " + 1'b1", " - 1'b1")
  swap("dec_to_inc", " - 1'b1", " + 1'b1")
  if (match(masked, / \+ 1[^0-9']/)) add("plus_one_to_two", RSTART, 4, " + 2")
  swap("plus_to_minus", " + ", " - ")
  swap("minus_to_plus", " - ", " + ")
  swap("true_to_false", "1'b1", "1'b0")
  swap("false_to_true", "1'b0", "1'b1")

  if (match(masked, /\[[0-9]+\]/)) {
    number = substr(masked, RSTART + 1, RLENGTH - 2) + 0
    add("index_bit", RSTART, RLENGTH, "[" flip_bit0(number) "]")
  }
  if (match(masked, /(<<<|>>>|<<|>>) [0-9]+/)) {
    at = index(substr(masked, RSTART), " ") + RSTART
    number = substr(masked, at, RSTART + RLENGTH - at) + 0
    add("shift_bit", at, RSTART + RLENGTH - at, flip_bit0(number))
  }
  swap("shl_to_shr", " << ", " >> ")
  swap("shr_to_shl", " >> ", " << ")
  swap("xor_to_or", " ^ ", " | ")
  swap("and_to_bitor", " & ", " | ")
  swap("or_to_bitand", " | ", " & ")
  if (match(masked, /~[A-Za-z_(]/)) add("drop_invert", RSTART, 1, "")
}

function balanced(s,    t) {
  t = s
  return gsub(/\(/, "", t) == gsub(/\)/, "", t) && gsub(/\[/, "", t) == gsub(/\]/, "", t) \
      && gsub(/\{/, "", t) == gsub(/\}/, "", t)
}

BEGIN {
  skip_words = "logic wire reg bit int integer genvar localparam parameter typedef input output " \
      "inout automatic static var const import export struct enum union function endfunction task endtask module endmodule " \
      "interface endinterface modport always always_ff always_comb always_latch initial final " \
      "generate endgenerate for foreach while repeat"
  split(skip_words, list, " ")
  for (k in list) skip[list[k]] = 1
  control_names = "(valid|ready|_en$|enable|fire|push|pop|state|busy|full|empty|grant|stall|done|_ok$|^ok$|pending|hit|last|start|sel)"
}

# Comments
in_comment { if (index($0, "*/")) in_comment = 0; next }
index($0, "/*") { if (!index($0, "*/")) in_comment = 1; next }

# Module header and port list
/^[ \t]*module[ \t]/ { in_header = 1 }
in_header { if ($0 ~ /^[ \t]*\)[ \t]*;/) in_header = 0; next }

# Lines without logic
{
  line = $0
  code = line
  sub(/\/\/.*/, "", code)
  sub(/[ \t]+$/, "", code)
  if (code ~ /^[ \t]*$/) next
  if (line ~ /\t|"|`|\$display|\$error|\$fatal|assert|'\{|#\(/) next
  if (code ~ /^[ \t]*[.)]/) next
  # A flipped reset condition holds the unit in reset, which every test sees, so we skip it
  if (code ~ /if \(!?rst_n[a-z_]*\)/) next
  if (!balanced(code)) next
  if (code !~ /(;|begin|\)|begin[ \t]*:[ \t]*[A-Za-z_0-9]+)$/) next

  split(code, word, /[^A-Za-z0-9_]+/)
  first = word[1] == "" ? word[2] : word[1]
  if (first in skip) next
  if (first !~ /^(assign|return|else|if|case|unique|priority|begin|end|default)$/ &&
      code ~ /^[ \t]*[A-Za-z_][A-Za-z0-9_:]*([ \t]*\[[^]]*\])*[ \t]+[A-Za-z_][A-Za-z0-9_]*([ \t]*\[[^]]*\])*[ \t]*(;|,|=)/) next

  # Faults that apply
  assigned = 0
  lhs = ""
  masked = mask_casts(mask_assign(code))
  faults_of()
  if (!faults) next

  # Control: conditions, comparisons, handshakes, flags and state
  target = lhs
  gsub(/\[[^]]*\]|[ \t]|.*\)/, "", target)
  sub(/^(assign|else|begin|end)+/, "", target)
  class = "data"
  if (code ~ /^[ \t]*(end[ \t]+)?(else[ \t]+)?(if|case|unique|priority)[ \t(]/ ||
      code ~ /^[ \t]*[A-Za-z0-9_'.:]+([ \t]*,[ \t]*[A-Za-z0-9_'.:]+)*[ \t]*:[^:]/ ||
      masked ~ / (&&|\|\||==|!=|<|<=|>|>=) |![A-Za-z_(]/ ||
      target ~ control_names ||
      masked ~ /\001+ *('[01]|[0-9]*'[bdh][0-9a-fA-F]+|[0-9]+);$/)
    class = "control"

  # The line number picks among the faults that apply
  pick = FNR % faults + 1
  print class "\t" unit "\t" file "\t" FNR "\t" fault_name[pick] "\t" line "\t" fault_text[pick] "\t" test
}
