# awk -v unit=<module> -v data="<output> ..." -f dv/gate/ports.awk netlist.v
# declarations and instance of one unit of a Yosys netlist for dv/gate/gate_reset_tb.sv; the
# outputs named in data are reported but not counted, and one written as <output>:<n>, an array
# of n structs, keeps the top bit of each, its valid field, counted; <output>:<n>:<k> also
# keeps the k lowest bits of each struct counted

BEGIN {
  count = split(data, names, / +/)
  for (i = 1; i <= count; i++) {
    delete part
    split(names[i], part, ":")
    if (part[2] != "") elements[part[1]] = part[2]
    if (part[3] != "") low_bits[part[1]] = part[3]
    is_data[part[1]] = 1
  }
  count = 0
}

$1 == "module" && index($2, unit "(") == 1 {
  body = 1
}

body && ($1 == "input" || $1 == "output") {
  name = $NF
  sub(/;$/, "", name)
  range = NF == 3 ? $2 " " : ""
  if ($1 == "input") {
    print "logic " range name ";"
    if (name != "clk_i" && name != "rst_ni") inputs = inputs (inputs == "" ? "" : ", ") name
  } else {
    print "wire " range name ";"
    outputs[++count] = name
    is_output[name] = 1
    width[name] = NF == 3 ? substr($2, 2, index($2, ":") - 2) + 1 : 1
  }
}

body && $1 == "endmodule" {
  body = 0
  found = 1
}

END {
  if (!found || count == 0) {
    print "error: no ports of module " unit > "/dev/stderr"
    exit 1
  }
  for (name in is_data) {
    if (!(name in is_output)) {
      print "error: " unit " has no output " name > "/dev/stderr"
      exit 1
    }
  }

  print ""
  print unit " u_unit (.*);"
  print ""
  print "task automatic set_inputs(logic value);"
  if (inputs != "") print "  {" inputs "} = {$bits({" inputs "}){value}};"
  print "endtask"
  print ""
  print "function automatic int unknown_outputs(bit verbose);"
  print "  int ports = 0;"
  for (i = 1; i <= count; i++) {
    name = outputs[i]
    if (name in elements) {
      bits = ""
      size = width[name] / elements[name]
      for (j = 1; j <= elements[name]; j++) {
        bits = bits (bits == "" ? "" : ", ") name "[" j * size - 1 "]"
        if (low_bits[name] > 0) {
          bits = bits ", " name "[" (j - 1) * size + low_bits[name] - 1 ":" (j - 1) * size "]"
        }
      }
      name = "{" bits "}"
    } else if (name in is_data) {
      continue
    }
    print "  if ((^" name ") === 1'bx) begin"
    print "    ports++;"
    print "    if (verbose) $display(\"gate reset: %0d unknown bits in " name "\", unknown_bits(" name "));"
    print "  end"
  }
  print "  return ports;"
  print "endfunction"
  print ""
  print "task automatic report_data_outputs;"
  for (i = 1; i <= count; i++) {
    if (!(outputs[i] in is_data)) continue
    print "  $display(\"gate reset: %0d unknown bits in data output " outputs[i] "\", unknown_bits(" outputs[i] "));"
  }
  print "endtask"
}
