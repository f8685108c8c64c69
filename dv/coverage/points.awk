# ============================================================================
# points.awk : hit counts of the home action cover points
# ============================================================================
# A point is hit when its cover property passed in any slice of any build.

/^C '/ {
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
  if (kv["f"] != file || kv["page"] !~ /^v_user/) next
  name = kv["o"]
  sub(/^.*\./, "", name)
  if (!(name in hits)) { order[++np] = name; line_of[name] = kv["l"] + 0 }
  hits[name] += count
}

END {
  for (i = 1; i <= np; i++)
    for (j = i + 1; j <= np; j++)
      if (line_of[order[j]] < line_of[order[i]]) { t = order[i]; order[i] = order[j]; order[j] = t }
  printf "%-28s %10s\n", "Cover point", "hits"
  for (i = 1; i <= np; i++) {
    printf "%-28s %10d\n", order[i], hits[order[i]]
    if (hits[order[i]] > 0) hit++
  }
  printf "cover points hit: %d / %d\n", hit, np
  if (np == 0) { print "coverage: no cover point data"; exit 1 }
  exit (hit < np)
}
