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
  need("port reference pins found", "one")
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
    need(corner_list[c] " port latency, input max", "late")
    need(corner_list[c] " port latency, input min", "early")
    need(corner_list[c] " port latency, output max", "early")
    need(corner_list[c] " port latency, output min", "late")
    need(corner_list[c] " ports not from the reference", "zero")
    need(corner_list[c] " ports without a path", "any")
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
  gsub(/[].$^+?(){}|\\[]/, "\\\\&", reference_regex)
  gsub(/\*/, "[^/]*", reference_regex)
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

# Every port must have been timed from the pin that the constraints name,
# at its early or late arrival at that corner as the search requires. A
# figure given twice is not taken.
function take(name, value) {
  if (name in figure) {
    value = "repeated"
  }
  figure[name] = value
}

FILENAME == report_log && /^signoff port_reference_pin / {
  take("port reference pins found", $5)
  reference_name = $3
  endpoint["port reference pins found"] = "  " $3
}

FILENAME == report_log && /^signoff port_reference / {
  take($3 " port reference, early", $4)
  take($3 " port reference, late", $5)
  unit[$3 " port reference, early"] = " ps"
  unit[$3 " port reference, late"] = " ps"
}

FILENAME == report_log && /^signoff port_latency / {
  name = $3 " port latency, " $5 " " $4
  take(name, $6 == $7 ? $6 : $6 ".." $7)
  unit[name] = " ps"
  other[$3] += $9
  if (!(($3 " ports without a path") in figure) || $10 > figure[$3 " ports without a path"]) {
    figure[$3 " ports without a path"] = $10
  }
  if ($8 + 0 == 0) {
    figure[name] = "none"
  }
  figure[$3 " ports not from the reference"] = other[$3]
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

function at_reference(name,    corner, expected) {
  corner = substr(name, 1, index(name, " ") - 1)
  expected = figure[corner " port reference, " conditions[name]]
  if (!is_number(expected)) {
    return 0
  }
  return figure[name] - expected <= 0.01 && expected - figure[name] <= 0.01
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
    } else if (conditions[name] == "one" && (figure[name] != 1 || reference_name !~ reference_regex)) {
      verdict = "  FAILED, not one pin of " reference_pattern
    } else if ((conditions[name] == "early" || conditions[name] == "late") && !at_reference(name)) {
      verdict = "  FAILED, not the " conditions[name] " arrival at the reference pin"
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
