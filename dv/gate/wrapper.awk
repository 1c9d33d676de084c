# awk -v unit=<module> -v params="<name>=<value> ..." [-v copy=<name>] -f dv/gate/wrapper.awk rtl/<module>.sv
# keeps the header of the module and puts the netlist where the parameters match those it was
# synthesized with, and the renamed RTL elsewhere; copy adds an int parameter of that name,
# -1 by default, for a unit whose copies the RTL does not number

$1 == "module" && $2 ~ "^" unit "($|[ (])" {
  header = 1
}

# the added parameter goes first in the parameter list, or makes one
header && copy != "" && !added && $0 ~ /^ *#\( *$/ {
  print
  print "    parameter int " copy " = -1,"
  added = 1
  next
}

header && copy != "" && !added && $0 ~ /^ *\( *$/ {
  print "#("
  print "    parameter int " copy " = -1"
  print ") ("
  added = 1
  next
}

header {
  print
  line = $0
  sub(/=.*/, "", line)
  if (line ~ /^ *parameter /) {
    count = split(line, words, /[ ,]+/)
    name = words[count] == "" ? words[count - 1] : words[count]
    rtl_params = rtl_params (rtl_params == "" ? "" : ", ") "." name "(" name ")"
  }
  if ($0 ~ /^\);/) {
    header = 0
    found = 1
  }
}

END {
  if (!found) {
    print "error: no header of module " unit > "/dev/stderr"
    exit 1
  }
  if (copy != "" && !added) {
    print "error: no place for parameter " copy " in the header of " unit > "/dev/stderr"
    exit 1
  }

  condition = ""
  count = split(params, pairs, / +/)
  for (i = 1; i <= count; i++) {
    if (pairs[i] == "") continue
    split(pairs[i], pair, "=")
    condition = condition (condition == "" ? "" : " && ") "(" pair[1] " == " pair[2] ")"
  }
  if (condition == "") condition = "1'b1"

  print ""
  print "  if (" condition ") begin : g_gate"
  print "    initial $display(\"gate: %m runs the netlist\");"
  print "    " unit "_gate u_gate (.*);"
  print "  end else begin : g_rtl"
  print "    " unit "_rtl" (rtl_params == "" ? "" : " #(" rtl_params ")") " u_rtl (.*);"
  print "  end"
  print ""
  print "endmodule"
}
