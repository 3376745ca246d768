#!/usr/bin/env bash
set -euo pipefail

data=${1:?usage: cov_summary.sh COVERAGE_DAT [bins]}
mode=${2:-points}
[ "$mode" = points ] || [ "$mode" = bins ] || { echo "cov_summary: unknown mode $mode" >&2; exit 1; }
[ -s "$data" ] || { echo "cov_summary: $data missing or empty" >&2; exit 1; }

lines=$(mktemp)
trap 'rm -f "$lines"' EXIT

LC_ALL=C awk -v mode="$mode" '
  /^C / {
    line = $0
    count = line
    sub(/.*\047 /, "", count)
    if (index(line, "v_covergroup") == 0) next
    if (count !~ /^[0-9]+$/) { bad++; next }
    start = index(line, "\001h\002")
    if (start == 0) { bad++; next }
    name = substr(line, start + 3)
    sub(/\047.*/, "", name)
    sub(/\001.*/, "", name)
    sub(/^__vlAnonCG_/, "", name)
    split(name, part, ".")
    point = part[1] "." part[2]
    bin = substr(name, length(point) + 2)
    key = point SUBSEP bin
    if (!(key in hits)) { bins[point]++; order[point] = order[point] " " bin }
    hits[key] += count
  }
  END {
    if (bad) { print "cov_summary: " bad " covergroup lines without a name or count" > "/dev/stderr"; exit 1 }
    total = 0; covered = 0
    for (point in bins) {
      hit = 0; missing = ""
      m = split(substr(order[point], 2), names, " ")
      for (j = 1; j <= m; j++) {
        if (hits[point, names[j]] > 0) hit++
        else missing = missing " " names[j]
        if (mode == "bins")
          printf "BIN %-30s %-20s %9d%s\n", point, names[j], hits[point, names[j]],
                 (hits[point, names[j]] > 0 ? "" : "  not hit")
      }
      printf "%-32s %4d of %4d bins%s\n", point, hit, bins[point], (missing == "" ? "" : "  missing:" missing)
      total += bins[point]; covered += hit
    }
    if (total == 0) { print "cov_summary: no covergroup data" > "/dev/stderr"; exit 1 }
    printf "TOTAL %d of %d bins (%.1f%%)\n", covered, total, 100.0 * covered / total
  }' "$data" > "$lines"

# Bins keep the order of the data file within their coverpoint
grep '^BIN ' "$lines" | sort -s -k2,2 || true
grep -v '^TOTAL\|^BIN ' "$lines" | sort
grep '^TOTAL' "$lines"
