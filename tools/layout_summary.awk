# Sign-off figures of one layout, read from the flow's log, the routing log
# and the final report, in that order. Every figure must be found and be a
# number, and each must meet its condition, or the summary exits 1.

function is_number(text) {
  return text ~ /^[-+]?[0-9]+(\.[0-9]+)?$/
}

function need(name, condition) {
  names[++count] = name
  conditions[name] = condition
}

BEGIN {
  need("signal nets", "any")
  need("open nets", "zero")
  need("router DRC violations", "zero")
  need("final DRC violations", "zero")
  need("antenna net violations", "zero")
  need("antenna pin violations", "zero")
  need("ports", "any")
  need("ports without a min or max delay", "zero")
  if (split(corners, corner_list, " ") == 0) {
    print "no corners given"
    no_corners = 1
    exit 1
  }
  for (c = 1; c in corner_list; c++) {
    need(corner_list[c] " setup slack", "not negative")
    need(corner_list[c] " hold slack", "not negative")
    need(corner_list[c] " recovery slack", "not negative")
    need(corner_list[c] " removal slack", "not negative")
    need(corner_list[c] " port reference, early", "any")
    need(corner_list[c] " port reference, late", "any")
    need(corner_list[c] " port latency, input max", "at reference")
    need(corner_list[c] " port latency, input min", "at reference")
    need(corner_list[c] " port latency, output max", "at reference")
    need(corner_list[c] " port latency, output min", "at reference")
    need(corner_list[c] " tree latency, earliest", "any")
    need(corner_list[c] " tree latency, latest", "any")
    need(corner_list[c] " tree skew", "any")
  }
  if (reference_pattern == "") {
    print "no reference pin of the port delays given to compare with"
    no_corners = 1
    exit 1
  }
  reference_regex = reference_pattern
  gsub(/[][.$^+?(){}|\\]/, "\\\\&", reference_regex)
  gsub(/\*/, ".*", reference_regex)
  reference_regex = "^" reference_regex "$"
  need("cell area", "any")
  need("layout run time", "any")
  need("layout peak memory", "any")
  flow_log = ARGV[1]
  route_log = ARGV[2]
  report_log = ARGV[3]
}

# Stage times, from the table that ends with a total
FILENAME == flow_log && /^Log +Elapsed/ {
  table = ""
}

FILENAME == flow_log {
  table = table $0 "\n"
}

FILENAME == flow_log && /^Total +[0-9]+ +[0-9]+ *$/ {
  printf "%s", table
  figure["layout run time"] = $2
  unit["layout run time"] = " s"
  figure["layout peak memory"] = $3
  unit["layout peak memory"] = " MB"
}

# Routing, last count of each
FILENAME == route_log && /DRT-0199/ {
  value = $NF
  sub(/\.$/, "", value)
  figure["router DRC violations"] = value
}

FILENAME == route_log && /ANT-000[12]/ && match($0, /Found [^ ]+ (net|pin) violations/) {
  split(substr($0, RSTART, RLENGTH), words, " ")
  figure["antenna " words[3] " violations"] = words[2]
}

# Final report
FILENAME == report_log && /^signoff drc / {
  figure["final DRC violations"] = $3
}

FILENAME == report_log && /^signoff nets / {
  figure["signal nets"] = $3
  figure["open nets"] = $5
}

FILENAME == report_log && /^signoff ports / {
  figure["ports"] = $3
  figure["ports without a min or max delay"] = $5
  listing = 1
  next
}

FILENAME == report_log && listing && /^  / {
  print "port delay check:" $0
  next
}

FILENAME == report_log {
  listing = 0
}

FILENAME == report_log && /^signoff slack / {
  name = $3 " " $4 " slack"
  figure[name] = $5
  unit[name] = " ps"
  endpoint[name] = "  " $6
}

# Every search of a port must have counted from the reference pin of the
# constraints, with the arrival that the pin has at that corner
FILENAME == report_log && /^signoff port_latency / {
  name = $3 " port latency, " $5 " " $4
  figure[name] = $6
  unit[name] = " ps"
  port_pin[name] = $7
  port_corner[name] = $3
}

FILENAME == report_log && /^signoff port_reference / {
  name = $3 " port reference, " ($4 == "max" ? "late" : "early")
  figure[name] = $5
  unit[name] = " ps"
  reference_pin[$3] = $6
}

FILENAME == report_log && /^signoff tree / {
  figure[$3 " tree latency, earliest"] = $5
  figure[$3 " tree latency, latest"] = $6
  figure[$3 " tree skew"] = $8
  unit[$3 " tree latency, earliest"] = " ps"
  unit[$3 " tree latency, latest"] = " ps"
  unit[$3 " tree skew"] = " ps"
}

FILENAME == report_log && /^Design area / {
  figure["cell area"] = $3
  unit["cell area"] = " um2"
}

function at_reference(name,    corner, early, late) {
  corner = port_corner[name]
  early = figure[corner " port reference, early"]
  late = figure[corner " port reference, late"]
  if (port_pin[name] != reference_pin[corner] || port_pin[name] !~ reference_regex) {
    return 0
  }
  if (!is_number(early) || !is_number(late)) {
    return 0
  }
  return figure[name] + 0 >= early - 0.01 && figure[name] + 0 <= late + 0.01
}

END {
  if (no_corners) {
    exit 1
  }
  for (n = 1; n <= count; n++) {
    name = names[n]
    if (!(name in figure)) {
      verdict = "  MISSING"
    } else if (!is_number(figure[name])) {
      verdict = "  UNPARSED"
    } else if (conditions[name] == "zero" && figure[name] + 0 != 0) {
      verdict = "  FAILED"
    } else if (conditions[name] == "not negative" && figure[name] ~ /^-/) {
      verdict = "  FAILED"
    } else if (conditions[name] == "at reference" && !at_reference(name)) {
      verdict = "  FAILED, not from " reference_pattern " at its arrival"
    } else {
      verdict = ""
    }
    if (verdict != "") {
      failed++
    }
    printf "%-34s %s%s%s%s\n", name, figure[name], unit[name], verdict, endpoint[name]
  }
  if (failed) {
    printf "layout not clean: %d of %d figures missing, unparsed or failed\n", failed, count
    exit 1
  }
  print "layout clean"
}
