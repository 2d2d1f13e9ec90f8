#!/usr/bin/env bash
# Usage: scripts/draw_mutants.sh [--control N] [--since COMMIT] UNIT COUNT [TEST]
#
# Appends COUNT rows for UNIT to dv/mutants/mutants.tsv. Lines are drawn from rtl/UNIT.sv and
# rtl/UNIT_*.sv, N of them control lines (half of COUNT rounded up unless given), and a line already
# in the table is never drawn again. With --since, only lines added or changed since COMMIT are drawn
# (git diff -U0 -w COMMIT against the working tree, so a line whose only change is white space is left out).
# TEST is the pytest node id that must catch the faults, by default the unit's only test module.
set -euo pipefail

usage() {
  echo "usage: $0 [--control N] [--since COMMIT] UNIT COUNT [TEST]" >&2
  exit 2
}

control_count=
since=
while (($# > 0)); do
  case $1 in
    --control)
      (($# >= 2)) || usage
      control_count=$2
      shift 2
      ;;
    --since)
      (($# >= 2)) || usage
      since=$2
      shift 2
      ;;
    *) break ;;
  esac
done
if [[ $# -lt 2 || ! $2 =~ ^[0-9]+$ ]] || [[ -n $control_count && ! $control_count =~ ^[0-9]+$ ]]; then
  usage
fi
unit=$1
count=$2
control_count=${control_count:-$(((count + 1) / 2))}
((control_count <= count)) || { echo "draw_mutants: more control rows than rows" >&2; exit 2; }
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
cd "$root"

die() {
  echo "draw_mutants: $*" >&2
  exit 1
}

for tool in shuf openssl perl; do
  command -v $tool > /dev/null || die "$tool not found"
done
[[ -f $table ]] || die "no table at $table"

mapfile -t files < <(ls rtl/"$unit".sv rtl/"$unit"_*.sv 2> /dev/null || true)
((${#files[@]} > 0)) || die "no RTL files for $unit"

# Lines added or changed since the given commit, as file:line, one per line
changed=
if [[ -n $since ]]; then
  git rev-parse --verify --quiet "$since^{commit}" > /dev/null || die "no commit $since"
  changed=$(git diff -U0 --ignore-all-space --no-color --no-ext-diff --src-prefix=a/ --dst-prefix=b/ "$since" -- "${files[@]}" | awk '
    /^\+\+\+ / { file = substr($2, 3); next }
    /^@@ / {
      split($3, range, ",")
      first = substr(range[1], 2) + 0
      size = (2 in range) ? range[2] + 0 : 1
      for (line = first; line < first + size; line++) print file ":" line
    }
  ')
  [[ -n $changed ]] || die "no line of $unit changed since $since"
fi

if [[ $# -ge 3 ]]; then
  test_id=$3
else
  mapfile -t modules < <(ls dv/tb/"$unit"/test_*.py 2> /dev/null || true)
  ((${#modules[@]} == 1)) || die "give the test for $unit, ${#modules[@]} test modules found"
  test_id=${modules[0]}
fi

# Fault operators, tried in turn from a rotating start so that rows spread over all of them
operators=(
  's/==/!=/'
  's/!=/==/'
  's/ \+ / - /'
  's/ - / + /'
  's/ & / | /'
  's/ \| / & /'
  's/ && / || /'
  's/ \|\| / && /'
  "s/1'b1/1'b0/"
  "s/1'b0/1'b1/"
  's/ < / >= /'
  's/ > / <= /'
  "s/\\b(\\d+)'d(\\d+)\\b/\$2 + 1 < 2 ** \$1 ? \"\$1'd\" . (\$2 + 1) : \$&/e"
  's/\bif \((.*)\)( begin)?$/if (!($1))$2/'
  'swap-enable'
)
enable_pattern='\b[a-z][a-z0-9_]*(enable|_en|strobe)[a-z0-9_]*\b'

# Prints the line with one operator applied, or nothing
mutate() {
  local operator=$1 file=$2 text=$3 mutated
  if [[ $operator == swap-enable ]]; then
    local enable others
    enable=$(grep -oE "$enable_pattern" <<< "$text" | head -n 1) || return 0
    others=$(grep -ohE "$enable_pattern" "$file" | sort -u | grep -vx "$enable") || return 0
    mutated=$(ENABLE=$enable OTHER=$(head -n 1 <<< "$others") \
      perl -pe 's/\b\Q$ENV{ENABLE}\E\b/$ENV{OTHER}/' <<< "$text")
  else
    mutated=$(perl -pe "$operator" <<< "$text")
  fi
  [[ $mutated != "$text" ]] && echo "$mutated"
  return 0
}

seeded_bytes() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

# Candidate lines as file, line number and trimmed text, split into control and data logic
candidates() {
  awk -v kind="$1" -v restrict="${since:+1}" '
    BEGIN { if (restrict) while ((getline entry < "/dev/stdin") > 0) wanted[entry] = 1 }
    restrict && !((FILENAME ":" FNR) in wanted) { next }
    {
      text = $0
      sub(/^[ \t]+/, "", text)
      sub(/[ \t]+$/, "", text)
    }
    text == "" || text ~ /\t/ || text ~ /^\/\// { next }
    text ~ /^(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|module|endmodule|import|package|endpackage|function|endfunction|always_ff|always_comb|always_latch|generate|endgenerate|assert|assume|cover|`)/ { next }
    text ~ /^(end|begin|else|case|unique case|priority case|endcase)([^a-z0-9_]|$)/ && text !~ /if \(/ { next }
    {
      control = text ~ /(^|[^a-z_])(if|else|case|unique|priority)([^a-z_]|$)|state|valid|ready|enable|_en([^a-z]|$)|strobe|start|done|stall|flush|count|pointer|full|empty|lock|mode|select|first|last|\?/
      if ((kind == "control") == control) print FILENAME "\t" FNR "\t" text
    }
  ' "${files[@]}" <<< "$changed"
}

# Draws from one pool in its seeded order, appends the rows and prints how many it drew
draw() {
  local kind=$1 wanted=$2 file line text operator index mutated taken last_id
  local drawn=0
  taken=$(awk -F '\t' '!/^#/ && $1 != "id" { print $3 ":" $4 }' "$table")
  last_id=$(awk -F '\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
  while IFS=$'\t' read -r file line text; do
    ((drawn < wanted)) || break
    grep -qxF "$file:$line" <<< "$taken" && continue
    for ((index = 0; index < ${#operators[@]}; index++)); do
      operator=${operators[$(((last_id + index) % ${#operators[@]}))]}
      mutated=$(mutate "$operator" "$file" "$text")
      [[ -n $mutated ]] && break
    done
    [[ -n $mutated ]] || continue
    last_id=$((last_id + 1))
    printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$last_id" "$unit" "$file" "$line" "$text" "$mutated" "$test_id" >> "$table"
    taken+=$'\n'"$file:$line"
    drawn=$((drawn + 1))
  done < <(candidates "$kind" | shuf --random-source=<(seeded_bytes "cw-mutants-$unit-$kind"))
  echo "$drawn"
}

drawn_control=$(draw control "$control_count")
drawn_data=$(draw data $((count - drawn_control)))
if ((drawn_control + drawn_data < count)); then
  drawn_control=$((drawn_control + $(draw control $((count - drawn_control - drawn_data)))))
fi

echo "draw_mutants: $unit gets $((drawn_control + drawn_data)) rows ($drawn_control control, $drawn_data data)"
((drawn_control + drawn_data == count)) || die "only $((drawn_control + drawn_data)) of $count lines could be drawn"
