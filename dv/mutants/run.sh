#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

table=dv/mutants/mutants.tsv
list=dv/tests/regress.list
out=build/mutants
jobs=$(nproc)
proofs=0
while [[ ${1:-} == -* ]]; do
  case $1 in
    -j) jobs=$2; shift 2 ;;
    --proofs) proofs=1; out=build/mutant-proofs; shift ;;
    *) echo "mutants: unknown option $1"; exit 1 ;;
  esac
done
only=("$@")

for tool in slang eqy python3 make timeout; do
  command -v "$tool" > /dev/null || { echo "mutants: $tool not found"; exit 1; }
done
[[ -f $table ]] || { echo "mutants: no table $table"; exit 1; }
mkdir -p "$out"

# COPIES OF THE SOURCES
# The unit Makefiles find the RTL and tools/ three levels up, so each copy
# keeps rtl/ and dv/unit/ at the same depth.
make_copy() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir/dv"
  cp -r rtl "$dir/rtl"
  cp -r dv/unit "$dir/dv/unit"
  ln -s "$root/tools" "$dir/tools"
}

# TEST RUNS
# Prints PASS, FAIL or TIMEOUT for one test against the copy in $1.
run_test() {
  local dir=$1 name=$2 seed=$3 log=$4 limit=$5 max_line status
  if [[ $name == unit/* ]]; then
    local unit=${name#unit/}
    rm -f "$dir/build/$unit/sim_seed$seed.log"
    timeout "$limit" make -s -C "$dir/dv/unit/$unit" test SEEDS="$seed" > "$log" 2>&1
    status=$?
    cat "$dir/build/$unit/sim_seed$seed.log" >> "$log" 2>/dev/null
    if [[ $status -eq 124 ]]; then
      echo TIMEOUT
    elif [[ $status -eq 0 ]] && grep -q '^PASS' "$dir/build/$unit/sim_seed$seed.log" 2>/dev/null; then
      echo PASS
    else
      echo FAIL
    fi
  else
    # A test listed as ovl0/NAME runs NAME on the build without the overlay
    # and passes as NAME.
    max_line=$(awk -v t="$name" -v s="$seed" '$1 == t && $2 == s {print $3; exit}' "$list")
    timeout "$limit" make -s test TEST="$name" SEED="$seed" ${max_line:+MAX_LINE=$max_line} \
      RTL_F="$dir/rtl/ajg.f" > "$log" 2>&1
    status=$?
    if [[ $status -eq 124 ]]; then
      echo TIMEOUT
    elif [[ $status -eq 0 ]] && grep -q "^PASS ${name##*/}\b" "$log"; then
      echo PASS
    else
      echo FAIL
    fi
  fi
}

# Unit tests whose file list names the file or whose testbench is the
# row's unit, then the top-level tests, smallest build and shortest run first.
candidate_tests() {
  local file=$1 row_unit=$2 unit_dir unit
  for unit_dir in dv/unit/*/; do
    unit=$(basename "$unit_dir")
    if [[ $unit == "$row_unit" ]] || cat "$unit_dir"*.f 2> /dev/null | grep -q "/$file\$"; then
      awk -v t="unit/$unit" '$1 == t {print $1, $2}' "$list"
    fi
  done
  grep -Ev '^\s*(#|$)|^unit/' "$list" | awk '$3 == 512' \
    | awk 'NR == FNR {secs[$2 " " $3] = $4; next} {print $3, secs[$1 " " $2] + 0, $1, $2}' \
      "$out/base/results" - \
    | sort -k1,1n -k2,2n -s | awk '{print $3, $4}'
}

# The fault goes on the line drawn, found by its text and its neighbours as
# they stood when the row was committed, because other edits move lines.
# Without that version the line number alone is used. Prints the line the
# fault went on.
drawn_version() {
  local id=$1 file=$2 commit
  commit=$(git log --reverse --format=%H -G "^$id"$'\t' -- "$table" 2> /dev/null | head -1)
  [[ -n $commit ]] && git show "$commit:$file" 2> /dev/null
}

apply_fault() {
  python3 -B - "$@" << 'EOF'
import sys
sys.path.insert(0, "dv/mutants")
from locate import place
path, number, old, new, drawn_path = sys.argv[1:6]
with open(path) as handle:
    lines = handle.readlines()
texts = [text.rstrip("\n") for text in lines]
drawn = [text.rstrip("\n") for text in open(drawn_path)]
number = place(texts, drawn, int(number))
if number is None or number > len(lines) or lines[number - 1].count(old) != 1:
    sys.exit(1)
lines[number - 1] = lines[number - 1].replace(old, new)
with open(path, "w") as handle:
    handle.writelines(lines)
print(number)
EOF
}

# ONE ROW
run_row() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7 note=$8
  local dir=$out/$id verdict tried=() name seed limit start=$SECONDS
  local result=survived killer="" tests
  make_copy "$dir"

  local applied
  drawn_version "$id" "$file" > "$dir/drawn.v"
  if ! applied=$(apply_fault "$dir/$file" "$line" "$old" "$new" "$dir/drawn.v"); then
    printf '%s\t%s\t%s\t%s\n' "$id" "" "not applied" "$((SECONDS - start))" > "$dir/result"
    return
  fi
  [[ $applied == "$line" ]] || echo "mutants: $id applied on line $applied of $file, drawn on line $line"
  if ! slang -q -F "$dir/rtl/ajg.f" --top ajg_top -G MAX_LINE=512 > "$dir/build.log" 2>&1; then
    printf '%s\t%s\t%s\t%s\n' "$id" "" "build error" "$((SECONDS - start))" > "$dir/result"
    return
  fi

  # A row marked equivalent is checked for its line and its proof file,
  # and its proof runs only with --proofs. A waived row runs nothing.
  local proof=dv/mutants/equiv/$id.eqy
  if [[ $note == equivalent:* ]]; then
    if [[ ! -f $proof ]]; then
      result="no proof file"
    elif [[ $proofs == 0 ]]; then
      result="line found"
    else
      # The checker makes its work folder beside the configuration, so each
      # proof runs in a folder of its own.
      mkdir -p "$dir/equiv"
      sed -e "s#@GOLD@#$root/$out/base/rtl#g" -e "s#@GATE@#$root/$dir/rtl#g" "$proof" > "$dir/equiv/proof.eqy"
      if (cd "$dir/equiv" && timeout 3600 eqy -f -j 1 proof.eqy > eqy.log 2>&1); then
        result=proved
      else
        result="proof failed"
      fi
    fi
    printf '%s\t%s\t%s\t%s\n' "$id" "" "$result" "$((SECONDS - start))" > "$dir/result"
    return
  fi

  if [[ -n $test ]]; then
    tests=$test
  elif [[ $note == waived:* ]]; then
    tests=""
  else
    tests=$(candidate_tests "$(basename "$file")" "$unit")
  fi

  while read -r name seed; do
    [[ -n $name ]] || continue
    if ! grep -qx "PASS $name $seed [0-9]*" "$out/base/results"; then
      [[ -n $test ]] && result="test fails unmutated"
      continue
    fi
    limit=$(awk -v t="$name" -v s="$seed" '$2 == t && $3 == s {print 10 * $4 + 60; exit}' "$out/base/results")
    verdict=$(run_test "$dir" "$name" "$seed" "$dir/${name//\//_}_$seed.log" "$limit")
    tried+=("$name $seed $verdict")
    if [[ $verdict == FAIL ]]; then
      result=killed
      killer="$name $seed"
      break
    elif [[ $verdict == TIMEOUT && $result == survived ]]; then
      result="timeout"
    fi
  done <<< "$tests"

  printf '%s\n' "${tried[@]}" > "$dir/tried"
  printf '%s\t%s\t%s\t%s\n' "$id" "$killer" "$result" "$((SECONDS - start))" > "$dir/result"
}

# BASELINE
# Every candidate test runs once on an unmutated copy. A test that fails
# there cannot kill anything and is left out.
baseline_one() {
  local name=$1 seed=$2 start=$SECONDS verdict
  verdict=$(run_test "$out/base" "$name" "$seed" "$out/base/${name//\//_}_$seed.log" 3600)
  echo "$verdict $name $seed $((SECONDS - start + 1))"
}

export -f make_copy run_test candidate_tests drawn_version apply_fault run_row baseline_one
export root list out table proofs

# Only the tests that the table names run in the baseline, unless a row
# still needs a search, which takes every small test. The eye frames are
# never searched, because they are too long to run for every row.
base_tests() {
  python3 - "$table" "${only[@]}" << 'EOF'
import sys

only = sys.argv[2:]
named = []
search = False
for text in open(sys.argv[1]).read().splitlines():
    if text.startswith("#") or text.startswith("id\t") or not text.strip():
        continue
    fields = (text.split("\t") + [""] * 9)[:9]
    if only and fields[0] not in only:
        continue
    if fields[7]:
        named.append(fields[7])
    elif not fields[8].startswith(("waived:", "equivalent:")):
        search = True
print("search" if search else "named")
for test in dict.fromkeys(named):
    print(test)
EOF
}

start=$SECONDS
rm -rf "$out"
make_copy "$out/base"
if [[ $proofs == 0 ]]; then
  {
    read -r mode
    if [[ $mode == search ]]; then
      grep -Ev '^\s*(#|$)' "$list" | awk '$3 == 512 || $1 ~ /^unit\// {print $1, $2}'
    else
      cat
    fi
  } < <(base_tests) | xargs -r -P "$jobs" -L 1 bash -c 'baseline_one "$@"' _ > "$out/base/results"
  echo "mutants: baseline $(grep -c '^PASS' "$out/base/results") of $(wc -l < "$out/base/results") tests pass unmutated, $((SECONDS - start)) s"
  grep -v '^PASS' "$out/base/results" | sed 's/^/mutants: left out, /'
fi

# ROWS
# Fields go through NUL separators because the old and new texts hold spaces.
# With --proofs only the rows marked equivalent run. Otherwise the rows with
# the longest tests start first.
python3 - "$table" "$out" "$proofs" "${only[@]}" << 'EOF' | xargs -0 -r -P "$jobs" -n 8 bash -c 'run_row "$@"' _
import os
import sys

table, out, proofs, only = sys.argv[1], sys.argv[2], sys.argv[3] == "1", sys.argv[4:]
seconds = {}
if os.path.exists(os.path.join(out, "base", "results")):
    for text in open(os.path.join(out, "base", "results")):
        verdict, name, seed, taken = text.split()
        seconds[name + " " + seed] = int(taken)
rows = []
for text in open(table).read().splitlines():
    if text.startswith("#") or text.startswith("id\t") or not text.strip():
        continue
    fields = (text.split("\t") + [""] * 9)[:9]
    if only and fields[0] not in only:
        continue
    if proofs and not fields[8].startswith("equivalent:"):
        continue
    rows.append(fields)
rows.sort(key=lambda fields: -seconds.get(fields[7], 0))
for fields in rows:
    for value in (fields[0], fields[1], fields[2], fields[3], fields[5], fields[6], fields[7], fields[8]):
        sys.stdout.write(value + "\0")
EOF

# TABLE UPDATE AND SUMMARY
python3 - "$table" "$out" "$proofs" "${#only[@]}" << 'EOF'
import os
import sys

table, out, proofs, subset = sys.argv[1], sys.argv[2], sys.argv[3] == "1", sys.argv[4] != "0"
lines = open(table).read().splitlines()
status = 0
waivers = 0
rows = []
for index, text in enumerate(lines):
    if text.startswith("#") or text.startswith("id\t") or not text.strip():
        continue
    fields = (text.split("\t") + [""] * 9)[:9]
    note = fields[8] if fields[8].startswith(("waived:", "equivalent:")) else ""
    if note.startswith("waived"):
        waivers += 1
    if proofs and not note.startswith("equivalent"):
        continue
    outcome = "not run"
    seconds = ""
    path = os.path.join(out, fields[0], "result")
    if os.path.exists(path):
        _, killer, outcome, seconds = (open(path).read().rstrip("\n").split("\t") + ["", "", ""])[:4]
        if outcome == "killed":
            fields[7], fields[8] = killer, "killed"
        elif not note:
            fields[8] = outcome
        lines[index] = "\t".join(fields)
    good = outcome in ("killed", "proved")
    good = good or (outcome == "line found" and note.startswith("equivalent"))
    good = good or (outcome == "survived" and note.startswith("waived"))
    good = good or (outcome == "not run" and subset)
    if not good:
        status = 1
    rows.append((fields, outcome, seconds))

with open(table, "w") as handle:
    handle.write("\n".join(lines) + "\n")

for fields, outcome, seconds in rows:
    note = " (%s)" % fields[8] if fields[8].startswith(("waived:", "equivalent:")) else ""
    print("%-4s %-5s %-8s %-24s %5s s %s%s" % (fields[0], fields[1], fields[4], fields[7] or "-",
                                               seconds or "-", outcome, note))
if waivers > 2:
    print("mutants: %d waivers, at most two are allowed" % waivers)
    status = 1
counts = {}
for fields, outcome, seconds in rows:
    counts[outcome] = counts.get(outcome, 0) + 1
print("mutants: " + ", ".join("%d %s" % (n, key) for key, n in sorted(counts.items())))
sys.exit(status)
EOF
status=$?
echo "mutants: $((SECONDS - start)) s"
exit $status
