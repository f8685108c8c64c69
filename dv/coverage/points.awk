# ============================================================================
# points.awk : cover point hits and the runs that hit them
# ============================================================================
# Inputs, in order: the test list, the sources that hold cover properties
# (named relative to the repository), then the coverage files of the unit runs and of the list lines (each named
# by its list line number). A point is hit when its cover property passed in
# any instance of any build. Every cover property of the sources must appear
# in the data.

function fail(msg) { print "coverage: " msg; bad = 1 }

function point_name(f, n) { return (f == file) ? n : n " (" group_of(f) ")" }

function group_of(f,    g) {
  g = f
  sub(/^.*\//, "", g)
  sub(/\.sv$/, "", g)
  return g
}

FILENAME ~ /tests\.list$/ {
  if ($0 !~ /^[ \t]*(#|$)/) test_of[FNR] = $1 " " $2
  list_lines = FNR
  next
}

# sources: a label on its own line or in front of the cover property
FILENAME ~ /\.sv$/ {
  if (FNR == 1) { src = FILENAME; is_src[src] = 1; label = "" }
  if (match($0, /^[ \t]*c_[a-z0-9_]+[ \t]*:/)) {
    label = substr($0, RSTART, RLENGTH)
    gsub(/[ \t:]/, "", label)
  }
  if ($0 ~ /cover property/) {
    if (label == "") fail(src " line " FNR ": cover property without a label")
    else if (!((src, label) in declared)) {
      declared[src, label] = 1
      decl_order[++nd] = src SUBSEP label
    }
    label = ""
  }
  next
}

FNR == 1 {
  who = FILENAME
  sub(/^.*\//, "", who)
  sub(/\.dat$/, "", who)
  if (FILENAME ~ /\/top\/[0-9]+\.dat$/) {
    if (!((who + 0) in test_of)) fail(FILENAME " is not the data of a test list line")
    rank = who + 0
    who = test_of[rank]
    top_files++
  } else {
    who = "unit " who
    rank = 100000 + ++unit_files
  }
  if (!(who in who_rank)) { who_list[++nwho] = who; who_rank[who] = rank }
  if (rank < who_rank[who]) who_rank[who] = rank
}

/^#/ { next }

!/^C '.*' [0-9]+$/ { fail("unparsed line " FNR " of " FILENAME); next }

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
  if (!(kv["f"] in is_src) || kv["page"] !~ /^v_user/) next
  name = kv["o"]
  sub(/^.*\./, "", name)
  if (!((kv["f"], name) in declared)) { fail("cover point " name " of " kv["f"] " is not in its source"); next }
  hits[kv["f"], name] += count
  seen_data[kv["f"], name] = 1
  if (count > 0) hit_by[kv["f"], name, who] = 1
}

END {
  # runs in list order, then the unit runs
  for (i = 1; i <= nwho; i++)
    for (j = i + 1; j <= nwho; j++)
      if (who_rank[who_list[j]] < who_rank[who_list[i]]) { t = who_list[i]; who_list[i] = who_list[j]; who_list[j] = t }
  if (top_files == 0) fail("no top-level coverage data")
  if (nd == 0) fail("no cover property in the sources")
  printf "%-44s %10s %6s  %s\n", "Cover point", "hits", "runs", "first runs that hit it"
  for (i = 1; i <= nd; i++) {
    split(decl_order[i], part, SUBSEP)
    f = part[1]; p = part[2]
    if (!((f, p) in seen_data)) fail("cover point " point_name(f, p) " has no data")
    runs = 0
    list = ""
    for (r = 1; r <= nwho; r++) {
      if (!((f, p, who_list[r]) in hit_by)) continue
      runs++
      if (runs <= 3) list = list ((runs > 1) ? ", " : "") who_list[r]
    }
    printf "%-44s %10d %6d  %s%s\n", point_name(f, p), hits[f, p], runs, list, (runs > 3) ? ", ..." : ""
    if (hits[f, p] > 0) hit++
    else missed[++nmissed] = point_name(f, p)
  }
  printf "cover points hit: %d / %d, over %d test list lines and %d unit runs\n", hit, nd, top_files, unit_files
  for (i = 1; i <= nmissed; i++) fail("cover point " missed[i] " is not hit")
  exit bad
}
