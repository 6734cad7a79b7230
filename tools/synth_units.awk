# Unit table of tools/synth.tcl: every line read, every unit met
function number(field) {
  return field ~ /^[-+]?[0-9]+(\.[0-9]+)?$/
}

NR == 1 {
  if ($0 !~ /^unit +cells +slack_ps +tns_ps +failing +depth +bare_ps +resets +recovery_ps +endpoint$/) {
    print FILENAME ": unknown header: " $0
    bad = 1
  }
  next
}

NF != 10 || !number($2) || !number($8) {
  print FILENAME ": line " NR " can't be read: " $0
  bad = 1
  next
}

$3 == "-" {
  print "no timed endpoint in " $1
  bad = 1
}

$3 != "-" && (!number($3) || $3 + 0 < 0) {
  bad = 1
}

$8 > 0 && (!number($9) || $9 + 0 < 0) {
  print "reset recovery not met or not read in " $1 ": " $9
  bad = 1
}

$8 == 0 && $9 != "-" {
  print FILENAME ": line " NR " has a recovery slack without reset registers"
  bad = 1
}

END {
  if (NR < 2) {
    print FILENAME ": no units"
    bad = 1
  }
  if (bad) {
    print "timing not met"
    exit 1
  }
}
