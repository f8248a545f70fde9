# Coverage report of rtl/ and of the cover points, from a merged coverage file

function fail(message) {
  print "ERROR " message
  failed = 1
}

function pct(hit, total) {
  return total == 0 ? 100.0 : 100.0 * hit / total
}

function figure(hit, total) {
  return sprintf("%6.1f%% %5d/%-5d", pct(hit, total), hit, total)
}

# Set by the caller: min (percent), known (comma list), exclude, points and out (folder)
BEGIN {
  SEP1 = "\001"
  SEP2 = "\002"
  failed = 0

  # Exclusions: FILE FIRST[-LAST] TYPE REASON
  excludes = 0
  while ((getline line < exclude) > 0) {
    if (line ~ /^[ \t]*(#|$)/) continue
    n = split(line, word, /[ \t]+/)
    if (n < 4 || word[3] !~ /^(line|branch|all)$/ || word[2] !~ /^[0-9]+(-[0-9]+)?$/) {
      fail("exclusion line not understood: " line)
      continue
    }
    excludes++
    ex_file[excludes] = word[1]
    split(word[2], range, "-")
    ex_first[excludes] = range[1] + 0
    ex_last[excludes] = (2 in range) ? range[2] + 0 : range[1] + 0
    ex_type[excludes] = word[3]
    ex_text[excludes] = line
    ex_used[excludes] = 0
    delete range
  }
  close(exclude)
  if (excludes == 0 && (getline line < exclude) < 0) fail("cannot read " exclude)

  # Cover point names from their source, labels of the form "cp_name :"
  expected = 0
  while ((getline line < points) > 0) {
    if (match(line, /^[ \t]*cp_[a-z0-9_]+[ \t]*:/)) {
      name = substr(line, RSTART, RLENGTH)
      gsub(/[ \t:]/, "", name)
      expected++
      point_name[expected] = name
      point_count[name] = -1
    }
  }
  close(points)
  if (expected == 0) fail("no cover points found in " points)

  split(known, known_list, ",")
  for (i in known_list) is_known[known_list[i]] = 1

  print "# Coverage data of rtl/ only, written by dv/coverage/report.awk" > (out "/rtl.dat")
}

/^C '/ {
  text = $0
  sub(/^C '/, "", text)
  count = text
  sub(/^.*' /, "", count)
  sub(/' [0-9]+$/, "", text)
  delete field
  n = split(text, part, SEP1)
  for (i = 1; i <= n; i++) {
    if (part[i] == "") continue
    split(part[i], kv, SEP2)
    field[kv[1]] = kv[2]
  }

  if (field["t"] == "user") {
    name = field["o"]
    sub(/^.*\./, "", name)
    if (name in point_count) {
      if (point_count[name] < 0) point_count[name] = 0
      point_count[name] += count
    }
    next
  }

  if (field["f"] !~ /^rtl\//) next
  print > (out "/rtl.dat")
  type = field["t"]
  if (type != "line" && type != "branch") {
    other_types[type] = 1
    next
  }

  # One point per source location, whatever the instance and the build
  key = field["f"] SUBSEP field["l"] SUBSEP field["n"] SUBSEP type SUBSEP field["o"]
  if (!(key in hits)) {
    hits[key] = 0
    key_file[key] = field["f"]
    key_line[key] = field["l"] + 0
    key_type[key] = type
    key_text[key] = field["f"] ":" field["l"] " " type " " field["o"] \
        (field["S"] != "" ? " (lines " field["S"] ")" : "")
  }
  hits[key] += count
  seen_rtl = 1
}

END {
  if (!seen_rtl) fail("no rtl/ coverage points in the input")

  printf "" > (out "/uncovered.txt")
  printf "" > (out "/excluded.txt")
  for (key in hits) {
    file = key_file[key]
    type = key_type[key]
    excluded = 0
    for (e = 1; e <= excludes; e++) {
      if (ex_file[e] == file && key_line[key] >= ex_first[e] && key_line[key] <= ex_last[e] &&
          (ex_type[e] == "all" || ex_type[e] == type)) {
        excluded = 1
        ex_used[e]++
      }
    }
    if (excluded) {
      print key_text[key] " count " hits[key] >> (out "/excluded.txt")
      continue
    }
    unit = file
    sub(/^rtl\//, "", unit)
    sub(/\/.*$/, "", unit)
    files[file] = unit
    units[unit] = 1
    total[file, type]++
    unit_total[unit, type]++
    all_total[type]++
    if (hits[key] > 0) {
      hit[file, type]++
      unit_hit[unit, type]++
      all_hit[type]++
    } else {
      print key_text[key] >> (out "/uncovered.txt")
    }
  }
  close(out "/uncovered.txt")
  close(out "/excluded.txt")
  system("sort -t: -k1,1 -k2,2n -o " out "/uncovered.txt " out "/uncovered.txt")

  for (e = 1; e <= excludes; e++) {
    if (ex_used[e] == 0) fail("exclusion matches no coverage point: " ex_text[e])
  }
  for (type in other_types) print "note: points of type " type " are not counted"

  # Per file
  print "Line and branch coverage of rtl/ (points hit/total)"
  print ""
  printf "%-38s %-20s %-20s\n", "file", "lines", "branches"
  command = "sort"
  for (file in files) {
    printf "%-38s %-20s %-20s\n", file, figure(hit[file, "line"], total[file, "line"]),
        figure(hit[file, "branch"], total[file, "branch"]) | command
  }
  close(command)

  # Per unit
  print ""
  printf "%-38s %-20s %-20s\n", "unit", "lines", "branches"
  command = "sort"
  for (unit in units) {
    printf "%-38s %-20s %-20s\n", "rtl/" unit, figure(unit_hit[unit, "line"],
        unit_total[unit, "line"]), figure(unit_hit[unit, "branch"],
        unit_total[unit, "branch"]) | command
  }
  close(command)
  printf "%-38s %-20s %-20s\n", "total", figure(all_hit["line"], all_total["line"]),
      figure(all_hit["branch"], all_total["branch"])

  # Least covered files, lines and branches together
  print ""
  print "Ten least covered files"
  command = "sort -n | head -n 10"
  for (file in files) {
    both_hit = hit[file, "line"] + hit[file, "branch"]
    both_total = total[file, "line"] + total[file, "branch"]
    printf "%6.1f%% %5d missed  %s\n", pct(both_hit, both_total), both_total - both_hit,
        file | command
  }
  close(command)

  print ""
  printf "%d exclusions, %d points excluded\n", excludes, 0 + excluded_points()

  # Cover points
  print ""
  print "Cover points"
  missed = 0
  for (i = 1; i <= expected; i++) {
    name = point_name[i]
    if (point_count[name] < 0) {
      printf "  %-28s not in the coverage data\n", name
      fail("cover point " name " was not built into any run")
    } else if (point_count[name] == 0) {
      if (name in is_known) {
        printf "  %-28s missed (KNOWN)\n", name
      } else {
        printf "  %-28s MISSED\n", name
        missed++
      }
    } else {
      printf "  %-28s %d\n", name, point_count[name]
    }
  }

  line_pct = pct(all_hit["line"], all_total["line"])
  branch_pct = pct(all_hit["branch"], all_total["branch"])
  print ""
  if (line_pct < min) fail(sprintf("line coverage %.1f%% is under %d%%", line_pct, min))
  if (branch_pct < min) fail(sprintf("branch coverage %.1f%% is under %d%%", branch_pct, min))
  if (missed > 0) fail(missed " cover points missed")
  printf "coverage: %s, lines %.1f%%, branches %.1f%%, %d of %d cover points hit\n",
      failed ? "FAIL" : "PASS", line_pct, branch_pct, hit_points(), expected
  exit failed
}

function excluded_points(    e, sum) {
  sum = 0
  for (e = 1; e <= excludes; e++) sum += ex_used[e]
  return sum
}

function hit_points(    i, sum) {
  sum = 0
  for (i = 1; i <= expected; i++) if (point_count[point_name[i]] > 0) sum++
  return sum
}
