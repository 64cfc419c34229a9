#!/usr/bin/env bash
# Apply each mutant of dv/mutants/mutants.tsv to its own copy and run its test.
# Usage: mutants_run.sh UNIT... (only rows of these units run; MUTANT_JOBS copies at a time)
set -uo pipefail
table=dv/mutants/mutants.tsv
units=" $* "
jobs=${MUTANT_JOBS:-2}
out=${MUTANT_OUT:-build/mutants}
rm -rf "$out"
mkdir -p "$out"

# One compiler cache for every copy, keyed on paths relative to this tree
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=${OBJCACHE-ccache}
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$PWD}
  export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}
  ccache -z >/dev/null
fi

# Testbench binaries and model libraries of this tree's own build, copied with their times. The
# sources are copied with theirs too, so make in a copy rebuilds only what the mutated file
# reaches, and a copy of a tree that has not been built yet builds everything. The copies
# themselves are left out, also when MUTANT_OUT puts them elsewhere below build/.
seed_build() {
  [ -d build ] || return 0
  (cd build && find . \( -path ./mutants -o -path "./${out#build/}" -o -path ./ccache -o -path ./venv \
      -o -path ./top -o -path ./regen -o -path ./cov -o -path ./coverage \) -prune \
      -o -type f \( -perm -u+x -o -name '*.so' -o -path './model/*.a' -o -path './model/dpi_lib/*.o' \) -print0 |
    xargs -0 -r cp -p --parents -t "$1")
}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy="$out/$id" log="$out/$id.log" cur rc result
  mkdir -p "$copy/build"
  git ls-files -z | xargs -0 cp -p --parents -t "$copy"
  case $copy in
    /*) seed_build "$copy/build" ;;
    *) seed_build "$PWD/$copy/build" ;;
  esac
  cur=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$cur" != "$old" ]; then
    result=stale
  else
    OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
n = int(os.environ["LINE"]) - 1
indent = lines[n][: len(lines[n]) - len(lines[n].lstrip())]
lines[n] = indent + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
    (cd "$copy" && timeout 1800 make "$test" BUILD=build UNIT_PLUSARGS=+first_fail) > "$log" 2>&1
    rc=$?
    if [ $rc -ne 0 ] && grep -Eq '^(FAIL|.*Assertion failed|.*WATCHDOG)' "$log"; then
      result=killed
    elif [ $rc -eq 0 ]; then
      result=survived
    else
      result=no-kill-error
    fi
  fi
  printf '%s\t%s\n' "$id" "$result" > "$out/$id.result"
  echo "mutants: $id ($unit $file:$line) $result"
  rm -rf "$copy"
}

while IFS=$'\t' read -r id unit file line class old new test; do
  [ "$id" = "id" ] && continue
  case "$units" in *" $unit "*) ;; *) continue ;; esac
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$id" "$unit" "$file" "$line" "$old" "$new" "$test" &
done < "$table"
wait

if [ -n "${OBJCACHE:-}" ]; then
  echo "mutants: compiler cache"
  ccache -s
fi

printf 'id\tresult\n' > "$out/report.tsv"
cat "$out"/*.result 2>/dev/null | sort >> "$out/report.tsv"
column -t "$out/report.tsv"
# Every selected row must have run and been killed
want=$(awk -F'\t' -v u="$units" 'NR>1 && index(u, " " $2 " ") {n++} END {print n+0}' "$table")
killed=$(grep -c 'killed$' "$out/report.tsv")
echo "mutants: $killed of $want killed"
[ "$killed" -eq "$want" ]
