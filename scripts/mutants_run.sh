#!/usr/bin/env bash
# Apply each mutant of dv/mutants/mutants.tsv to its own copy and run its test.
# Usage: mutants_run.sh UNIT... (only rows of these units are run)
set -uo pipefail
table=dv/mutants/mutants.tsv
units=" $* "
out=build/mutants
mkdir -p "$out"
fail=0
report="$out/report.tsv"
printf 'id\tresult\n' > "$report"

while IFS=$'\t' read -r id unit file line class old new test; do
  [ "$id" = "id" ] && continue
  case "$units" in *" $unit "*) ;; *) continue ;; esac
  copy="$out/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 -I{} cp --parents {} "$copy"/
  cur=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$cur" != "$old" ]; then
    echo "mutants: $id line $file:$line no longer reads as the table says" >&2
    printf '%s\tstale\n' "$id" >> "$report"
    fail=1
    continue
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
n = int(os.environ["LINE"]) - 1
indent = lines[n][: len(lines[n]) - len(lines[n].lstrip())]
lines[n] = indent + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
  log="$copy.log"
  (cd "$copy" && timeout 1800 make "$test" BUILD=build) > "$log" 2>&1
  rc=$?
  if [ $rc -ne 0 ] && grep -Eq '^(FAIL|.*Assertion failed|.*WATCHDOG)' "$log"; then
    result=killed
  elif [ $rc -eq 0 ]; then
    result=survived
    fail=1
  else
    result=no-kill-error
    fail=1
  fi
  printf '%s\t%s\n' "$id" "$result" >> "$report"
  echo "mutants: $id ($unit $file:$line) $result"
  rm -rf "$copy"
done < "$table"

column -t "$report"
exit $fail
