#!/usr/bin/env bash
# Usage: dv/mutants/draw.sh [count [rtl/file.v ...]]. Prints new table rows on stdout.
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:-10}
shift $(($# > 0))
only=" $* "
table=dv/mutants/mutants.tsv
units=" cfg tgen walk axr dec tbw tbuf trd cvt clr out mon fifo "

# The same stream on every run, so a draw over unchanged RTL repeats
random_source() {
  openssl enc -aes-128-ctr -nosalt -pbkdf2 -iter 1 -pass pass:ajg-mutants < /dev/zero 2> /dev/null
}

# CANDIDATE LINES
# Each line takes the first operator of the list found in its code. The old
# text runs from the operand before that operator to the end of the code,
# so it is unique on the line.
candidates() {
  local file unit
  for file in $(grep -E '^ajg_[a-z0-9_]+\.v$' rtl/ajg.f); do
    unit=${file#ajg_}
    unit=${unit%.v}
    unit=${unit%%_*}
    [[ $units == *" $unit "* ]] || continue
    [[ $only == "  " || $only == *" rtl/$file "* ]] || continue
    awk -v file="rtl/$file" -v unit="$unit" '
      BEGIN {
        split(" == @ != @ && @ || @ < @ > @ >= @ + @ - @1'"'"'b0@1'"'"'b1@[1]", from, "@")
        split(" != @ == @ || @ && @ >= @ <= @ < @ - @ + @1'"'"'b1@1'"'"'b0@[0]", to, "@")
      }
      /^[ \t]*(\/\/|\/\*|\*)/ { next }
      /^[ \t]*(input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|`)/ { next }
      /^[ \t]*\.[A-Za-z_]|\$|(^|[^A-Za-z_])(for[ \t]*\(|assert)/ { next }
      {
        code = $0
        sub(/[ \t]*\/\/.*$/, "", code)
        for (k = 1; k in from; k++) {
          at = index(code, from[k])
          if (at == 0) continue
          match(substr(code, 1, at - 1), /[^ \t]*$/)
          old = substr(code, RSTART)
          new = substr(code, RSTART, at - RSTART) to[k] substr(code, at + length(from[k]))
          sub(/^[ \t]+/, "", old)
          sub(/^[ \t]+/, "", new)
          control = k <= 7 || code ~ /(^|[^A-Za-z_])(if|case)[ \t]*\(|\?|state|valid|ready|busy|pend|done|start|last|hold|flush|stall|full|empty/
          printf "%s\t%s\t%d\t%s\t%s\t%s\n", unit, file, FNR, control ? "control" : "data", old, new
          break
        }
      }' "rtl/$file"
  done
}

# DRAW
# One shuffle of every candidate line that no row holds, then half of the
# rows from control lines and, over the whole design, at most a fifth of
# them from one unit. A row holds the line that its text has moved to since
# it was drawn, not the line number in the table. Ids of rows that left
# are not used again.
last=$(awk -F '\t' '$1 ~ /^(# )?m[0-9]+$/ {sub(/^# /, "", $1); n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 0}' "$table")
held=$(python3 -B dv/mutants/locate.py)
candidates \
  | awk -F '\t' 'NR == FNR {seen[$1 FS $2] = 1; next} !(($2 FS $3) in seen)' <(printf '%s\n' "$held") - \
  | shuf --random-source=<(random_source) \
  | awk -F '\t' -v count="$count" -v last="$last" -v files="$only" '
      BEGIN {
        quota["control"] = int(count / 2)
        quota["data"] = count - quota["control"]
        cap = files ~ /rtl/ ? count : int((count + 4) / 5)
      }
      quota[$4] > 0 && taken[$1] < cap {
        quota[$4]--
        taken[$1]++
        printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\t\t\n", ++last, $1, $2, $3, $4, $5, $6
      }'
