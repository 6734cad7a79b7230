# Reset table of tools/reset_timing.tcl against the unit table of synthesis
function number(field) {
  return field ~ /^[-+]?[0-9]+(\.[0-9]+)?$/
}

FNR == 1 {
  file++
  if (file == 1 && $0 !~ / resets +recovery_ps +endpoint$/) {
    print FILENAME ": unknown header: " $0
    bad = 1
  }
  if (file == 2 && $0 !~ /^unit +resets +recovery_ps +removal_ps +endpoint$/) {
    print FILENAME ": unknown header: " $0
    bad = 1
  }
  next
}

file == 1 {
  synthesis[$1] = $8
  next
}

$1 == "synchronizer" {
  if (NF != 2 || !number($2) || $2 < 2) {
    print FILENAME ": line " FNR " can't be read: " $0
    bad = 1
  }
  synchronizer = 1
  next
}

NF != 5 || !number($2) || !number($3) || !number($4) {
  print FILENAME ": line " FNR " can't be read: " $0
  bad = 1
  next
}

{
  timed[$1] = $2
  if ($3 + 0 < 0) {
    print "reset recovery not met in " $1 ": " $3 " ps"
    bad = 1
  }
  if ($4 + 0 < 0) {
    print "reset removal not met in " $1 ": " $4 " ps"
    bad = 1
  }
}

END {
  if (!synchronizer) {
    print "no line for the synchronizer in the reset table"
    bad = 1
  }
  for (unit in synthesis) {
    if (synthesis[unit] != (unit in timed ? timed[unit] : 0)) {
      print "unit " unit ": " synthesis[unit] " reset registers in synthesis, " \
        (unit in timed ? timed[unit] : 0) " in the reset table"
      bad = 1
    }
  }
  for (unit in timed) {
    if (!(unit in synthesis)) {
      print "unit " unit " is in the reset table only"
      bad = 1
    }
  }
  if (bad) {
    print "reset timing not met"
    exit 1
  }
}
