# awk -v unit=<module> -v report="<output> ..." -f dv/gate/upset_ports.awk netlist.v
# declarations and the two instances of one unit of a Yosys netlist for dv/gate/gate_upset_tb.sv;
# outputs named in report tell of an upset, so they are left out of the comparison and returned
# by report_outputs instead

BEGIN {
  count = split(report, names, / +/)
  for (i = 1; i <= count; i++) if (names[i] != "") is_report[names[i]] = 1
  count = 0
}

$1 == "module" && index($2, unit "(") == 1 {
  body = 1
}

body && ($1 == "input" || $1 == "output") {
  name = $NF
  sub(/;$/, "", name)
  range = NF == 3 ? $2 " " : ""
  ports[++count] = name
  if ($1 == "input") {
    print "logic " range name ";"
    if (name != "clk_i" && name != "rst_ni") inputs = inputs (inputs == "" ? "" : ", ") name
  } else {
    print "wire " range "reference_" name ";"
    print "wire " range "upset_" name ";"
    is_output[name] = 1
    outputs++
  }
}

body && $1 == "endmodule" {
  body = 0
  found = 1
}

function instance(name, prefix,    i, port) {
  print ""
  print unit " " name " ("
  for (i = 1; i <= count; i++) {
    port = ports[i]
    printf "    .%s(%s%s)%s\n", port, port in is_output ? prefix : "", port, i < count ? "," : ""
  }
  print ");"
}

END {
  if (!found || outputs == 0) {
    print "error: no ports of module " unit > "/dev/stderr"
    exit 1
  }
  for (name in is_report) {
    if (!(name in is_output)) {
      print "error: " unit " has no output " name > "/dev/stderr"
      exit 1
    }
  }

  instance("u_reference", "reference_")
  instance("u_upset", "upset_")

  print ""
  print "task automatic set_inputs(logic value);"
  if (inputs != "") print "  {" inputs "} = {$bits({" inputs "}){value}};"
  print "endtask"
  print ""
  print "function automatic int unequal_outputs(bit verbose);"
  print "  int ports = 0;"
  for (i = 1; i <= count; i++) {
    name = ports[i]
    if (!(name in is_output) || name in is_report) continue
    print "  if (reference_" name " !== upset_" name ") begin"
    print "    ports++;"
    print "    if (verbose) $display(\"gate upset: " name " differs, %0d bits\", unequal_bits(reference_" name ", upset_" name "));"
    print "  end"
  }
  print "  return ports;"
  print "endfunction"
  print ""
  print "// {reference, upset}, each the OR of the outputs that report an upset"
  print "function automatic logic [1:0] report_outputs();"
  reference = ""
  upset = ""
  for (name in is_report) {
    reference = reference " | (|reference_" name ")"
    upset = upset " | (|upset_" name ")"
  }
  print "  return {1'b0" reference ", 1'b0" upset "};"
  print "endfunction"
}
