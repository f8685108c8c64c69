#!/usr/bin/env bash
# ============================================================================
# stores.sh : storage arrays of each unit at the parameter corner
# ============================================================================
# usage: stores.sh [output folder]
set -euo pipefail
out=${1:-build/stores}
mkdir -p "$out"

slice="-GNUM_SLICES=16 -GNUM_SETS=512 -GNUM_WAYS=16 -GLINE_BYTES=128 -GNUM_CLIENTS=32"
slice="$slice -GNUM_TRACKERS=64 -GSHARERS_EN=1"
tu="-GNUM_SLICES=16 -GLINE_BYTES=128"

# memory -nomap keeps every memory whole. Most stores are flat registers or
# one register per entry, so registers of 8 bits and more are kept as well,
# and those that differ only in an index are summed into one store. The
# three largest stores of each instance are printed.
survey() {
  yosys -q -l "$out/$1.log" -p "
    read_slang -f rtl/shn_llc_full.f --top $1 $2
    hierarchy -top $1
    proc
    opt_clean
    memory -nomap
    tee -q -o $out/$1.il dump t:\$mem_v2 t:\$*dff* r:WIDTH>=8 %i
  " >/dev/null
  awk -v top="$1" '
    $1 == "cell" { kind = ($2 == "$mem_v2") ? "memory" : "register"; name = $3; width = 0; size = 1 }
    $1 == "parameter" && $2 == "\\WIDTH" { width = $3 }
    $1 == "parameter" && $2 == "\\SIZE" { size = $3 }
    $1 == "end" && kind != "" {
      sub(/^\$driver\$/, "", name)
      if (name ~ /^\$auto\$/) { kind = ""; next }
      sub(/^\\/, "", name)
      gsub(/\[[0-9]+\]/, "[*]", name)
      if (kind == "memory") sub(/\.mem$/, "", name)
      path = name
      if (!sub(/\.[^.]*$/, "", path)) path = "-"
      key = top "." path " " name
      bits[key] += width * size
      copies[key]++
      shape[key] = size " x " width
      kinds[key] = kind
      kind = ""
    }
    END {
      for (key in bits) {
        split(key, part, " ")
        printf "%s %d %s %d %s %s\n", part[1], bits[key], kinds[key], copies[key], shape[key], part[2]
      }
    }
  ' "$out/$1.il" | sort -k1,1 -k2,2nr |
    awk '{ if ($1 != unit) { unit = $1; n = 0 } if (n++ < 3)
      printf "%-44s %9d  %-8s %3d x %5d x %-5d %s\n", $1, $2, $3, $4, $5, $7, $8 }'
}

survey shn_llc_slice "$slice"
survey shn_llc_regs "$slice"
survey shn_mesi_tu "$tu"
survey shn_gpu_tu "$tu"
