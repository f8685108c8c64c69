# ============================================================================
# summary.awk : line and branch coverage of the RTL per file
# ============================================================================
# Inputs are exclusions.txt and a merged verilator_coverage data file. listed
# names the RTL files of the file lists and the include files, whose functions
# are compiled into every module that includes them, and structural those of them with no
# always block, initial block or function, which have no coverage points. Any
# other listed file without points fails the run. A line counts as hit when any
# block spanning it ran in any instance, and a branch point (if, else, case
# item) when it ran in any instance.

function excluded(file, line,    i) {
  for (i = 1; i <= nexcl; i++)
    if (excl_file[i] == file && line >= excl_first[i] && line <= excl_last[i]) {
      excl_used[i] = 1
      return 1
    }
  return 0
}

# exclusions: file, line or first-last, reason
FNR == NR {
  if ($0 ~ /^[ \t]*(#|$)/) next
  nexcl++
  excl_file[nexcl] = $1
  split($2, range, "-")
  excl_first[nexcl] = range[1] + 0
  excl_last[nexcl]  = (range[2] == "") ? range[1] + 0 : range[2] + 0
  reason = $0
  sub(/^[ \t]*[^ \t]+[ \t]+[^ \t]+[ \t]*/, "", reason)
  if (reason == "") { printf "coverage: exclusion %s %s has no reason\n", $1, $2; bad = 1 }
  next
}

/^#/ { next }

!/^C '.*' [0-9]+$/ { printf "coverage: unparsed line %d of %s\n", FNR, FILENAME; bad = 1; next }

# coverage points
{
  count = $NF + 0
  key = $0
  sub(/^C '/, "", key)
  sub(/' [0-9]+$/, "", key)
  n = split(key, fields, "\001")
  delete kv
  for (i = 2; i <= n; i++) {
    split(fields[i], pair, "\002")
    kv[pair[1]] = pair[2]
  }
  file = kv["f"]
  if (file !~ /^rtl\/.*\.vh?$/) next
  starts[file, kv["l"] + 0] = 1
  if (index(" " listed " ", " " file " ") == 0) { unlisted[file] = 1; next }
  if (kv["page"] !~ /^v_(line|branch)\//) {
    if (!(kv["page"] in odd_page)) printf "coverage: unexpected point type %s in %s\n", kv["page"], file
    odd_page[kv["page"]] = 1
    bad = 1
    next
  }
  files[file] = 1

  # lines spanned by the point
  spans = (kv["S"] == "") ? kv["l"] : kv["S"]
  ns = split(spans, parts, ",")
  for (i = 1; i <= ns; i++) {
    split(parts[i], range, "-")
    last = (range[2] == "") ? range[1] : range[2]
    for (l = range[1] + 0; l <= last + 0; l++) {
      if (excluded(file, l)) { excl_lines[file SUBSEP l] = 1; continue }
      lkey = file SUBSEP l
      if (!(lkey in line_hit)) line_hit[lkey] = 0
      if (count > 0) line_hit[lkey] = 1
    }
  }

  if (kv["page"] ~ /^v_branch/) {
    if (excluded(file, kv["l"] + 0)) next
    bkey = file SUBSEP kv["l"] SUBSEP kv["n"] SUBSEP kv["o"]
    if (!(bkey in branch_hit)) branch_hit[bkey] = 0
    if (count > 0) branch_hit[bkey] = 1
  }
}

END {
  for (k in line_hit)   { split(k, p, SUBSEP); lines_all[p[1]]++;    lines_hit[p[1]]    += line_hit[k] }
  for (k in branch_hit) { split(k, p, SUBSEP); branches_all[p[1]]++; branches_hit[p[1]] += branch_hit[k] }

  printf "%-36s %15s %8s %15s %8s\n", "RTL file", "lines", "", "branches", ""
  ns = split(structural, plain, " ")
  for (i = 1; i <= ns; i++) is_plain[plain[i]] = 1
  nl = split(listed, want, " ")
  for (i = 1; i <= nl; i++) {
    if (want[i] in files) continue
    files[want[i]] = 1
    no_points[want[i]] = 1
    if (!(want[i] in is_plain)) missing[++nmissing] = want[i]
  }
  nf = 0
  for (f in files) order[++nf] = f
  for (i = 1; i <= nf; i++)
    for (j = i + 1; j <= nf; j++)
      if (order[j] < order[i]) { t = order[i]; order[i] = order[j]; order[j] = t }
  for (i = 1; i <= nf; i++) {
    f = order[i]
    if (f in no_points) {
      printf "%-36s %15s %8s %15s %8s\n", f, "no points", "", "no points", ""
      continue
    }
    printf "%-36s %7d / %5d %7.1f%% %7d / %5d %7.1f%%\n", f,
      lines_hit[f], lines_all[f], lines_all[f] ? 100 * lines_hit[f] / lines_all[f] : 100,
      branches_hit[f], branches_all[f], branches_all[f] ? 100 * branches_hit[f] / branches_all[f] : 100
    total_lines += lines_all[f]; total_lines_hit += lines_hit[f]
    total_branches += branches_all[f]; total_branches_hit += branches_hit[f]
  }
  line_pct   = total_lines ? 100 * total_lines_hit / total_lines : 0
  branch_pct = total_branches ? 100 * total_branches_hit / total_branches : 0
  printf "%-36s %7d / %5d %7.1f%% %7d / %5d %7.1f%%\n", "total",
    total_lines_hit, total_lines, line_pct, total_branches_hit, total_branches, branch_pct
  ne = 0
  for (k in excl_lines) ne++
  printf "excluded lines: %d\n", ne

  # an exclusion starts where a coverage point starts, so one left behind
  # by a moved line is found
  for (i = 1; i <= nexcl; i++)
    if (excl_used[i] && !((excl_file[i], excl_first[i]) in starts)) {
      printf "coverage: exclusion %s %d-%d does not start at a coverage point\n", excl_file[i], excl_first[i],
        excl_last[i]
      bad = 1
    }
  for (i = 1; i <= nexcl; i++)
    if (!excl_used[i]) {
      printf "coverage: exclusion %s %d-%d matches no coverage point\n", excl_file[i], excl_first[i], excl_last[i]
      bad = 1
    }
  for (i = 1; i <= nmissing; i++) {
    printf "coverage: %s has procedural code but no coverage data\n", missing[i]
    bad = 1
  }
  for (f in unlisted) printf "not counted, in neither file list: %s\n", f
  if (nf == 0) { print "coverage: no RTL coverage data"; bad = 1 }
  if (line_pct < threshold)   { printf "coverage: line coverage %.1f%% is below %d%%\n", line_pct, threshold; bad = 1 }
  if (branch_pct < threshold) { printf "coverage: branch coverage %.1f%% is below %d%%\n", branch_pct, threshold; bad = 1 }
  exit bad
}
