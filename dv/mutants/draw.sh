#!/usr/bin/env bash
# Draw RTL lines for the mutation run
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
operators=$here/operators.txt
table=$here/table.tsv
per_class=15
per_change=2

usage() {
  echo "usage: draw.sh new SEED | add SEED | since REV SEED | prune | list" >&2
  exit 2
}

# Give a repeatable byte stream for shuf
random_stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -pbkdf2 -nosalt </dev/zero 2>/dev/null
}

# List candidate lines as file, line, class and text
list_candidates() {
  cd "$root"
  for file in rtl/lmf_*.sv; do
    awk -v file="$file" -v operators="$operators" '
      BEGIN {
        while ((getline row < operators) > 0) {
          if (row ~ /^#/ || row == "") continue
          split(row, field, "\t")
          patterns[++pattern_count] = field[2]
        }
        control = "valid|ready|state|count|ptr|head|tail|credit|free|hazard|pick|grant|winner|" \
                  "eligible|mode|full|empty|busy|pending|urgent|older|age|starve|wait|occup|" \
                  "allowed|limit|rr_|refuse|quiesce|idle|stall|chain|token|fire|accept|hit|" \
                  "last|done|alloc|merge|pin|order|tier|timer|bucket|admit|complete|clear|" \
                  "push|pop|issue|open|gap|reserve|threshold|qualify|select|seen|enable|released|" \
                  "outstanding|pointer|stay|prefer|level|deficit|running|return|forwarded|younger|^port$|index|qualified"
        payload = "data|addr|strb|mask|payload|byte"
        data = payload "|row|column|resp|field|info|_id|id_|tag|len|size|burst|kind|hash|bit|map|line"
      }

      # Skip assertion code and block comments
      /^`ifndef SYNTHESIS/ { skip = 1; next }
      skip && /^`endif/ { skip = 0; next }
      skip { next }
      /\/\*/ { in_comment = 1 }
      in_comment { if ($0 ~ /\*\//) in_comment = 0; next }

      # Keep only function bodies of the package
      file ~ /_pkg\.sv$/ && /^ *function / { in_function = 1; next }
      file ~ /_pkg\.sv$/ && /^ *endfunction/ { in_function = 0; next }
      file ~ /_pkg\.sv$/ && !in_function { next }

      {
        text = $0
        sub(/^ +/, "", text)
        sub(/ +$/, "", text)
      }

      # Drop comments, blank lines, block keywords and declarations
      text == "" || text ~ /^\/\// || text ~ /\/\// || text ~ /"/ { next }
      text ~ /^(end|begin|else|endcase|endgenerate|generate|end else|end else begin|else begin)( *: *[A-Za-z_0-9]+)?$/ { next }
      text ~ /^(logic|input|output|inout|wire|reg|int|integer|bit|byte|genvar|localparam|parameter|typedef|module|endmodule|import|function|endfunction|task|endtask|package|endpackage|automatic|var|struct|enum|initial|final)([^A-Za-z0-9_]|$)/ { next }
      text ~ /^[A-Za-z_][A-Za-z0-9_]*_[te]( |\[|$)/ { next }
      text ~ /^[A-Za-z_][A-Za-z0-9_:]*::[A-Za-z_0-9]+ / { next }
      text ~ /(assert|assume|cover|\$display|\$error|\$fatal)/ { next }

      # Keep lines that at least one operator changes
      {
        applies = 0
        for (i = 1; i <= pattern_count; i++) {
          if (text ~ patterns[i]) { applies = 1; break }
        }
        if (!applies) next
      }

      # Classify by the assigned name, a port name or the condition
      {
        subject = text
        if (match(text, /^\.[A-Za-z_0-9]+\(/)) {
          subject = substr(text, 2, RLENGTH - 2)
        } else if (text ~ /^(if|else if|end else if|for|case|unique case|while) ?\(/) {
          subject = "valid"
        } else if (match(text, /^[A-Za-z_][A-Za-z_0-9.]*(\[[^]]*\])*(\.[A-Za-z_0-9]+)* (<=|=) /)) {
          subject = substr(text, 1, RLENGTH)
          sub(/\[.*$/, "", subject)
          sub(/ (<=|=) $/, "", subject)
        }
        if (subject ~ payload) class = "data"
        else if (subject ~ control) class = "control"
        else if (subject ~ data) class = "data"
        else class = (text ~ control) ? "control" : "data"
        printf "%s\t%d\t%s\t%s\n", file, FNR, class, text
      }
    ' "$file"
  done
}

# List the lines of rtl/ added or changed since a revision as file and line
changed_lines() {
  git -C "$root" diff --no-color --no-ext-diff --src-prefix=a/ --dst-prefix=b/ -U0 "$1" -- rtl | awk '
    /^\+\+\+ / { file = substr($2, 3); next }
    /^@@ / {
      count = split($3, range, ",")
      start = substr(range[1], 2) + 0
      length_new = count > 1 ? range[2] + 0 : 1
      for (i = 0; i < length_new; i++) printf "%s\t%d\n", file, start + i
    }'
}

# Leave out candidate lines already in the table
untaken() {
  awk -F'\t' -v table="$table" '
    BEGIN { while ((getline row < table) > 0) { split(row, f, "\t"); taken[f[3] "\t" f[7]] = 1 } }
    !(($1 "\t" $4) in taken)'
}

# Report the candidate lines of each class
count_candidates() {
  echo "draw: $(awk -F'\t' '$3 == "control"' "$1" | wc -l) control and" \
    "$(awk -F'\t' '$3 == "data"' "$1" | wc -l) data candidate lines, seed $2"
}

# Pick a test by unit
unit_test() {
  case "$(basename "$1" .sv)" in
    lmf_top_min) echo "rd_random 3 min" ;;
    lmf_coh_*) echo "coh_random 1 default" ;;
    lmf_csr) echo "csr_regs 1 default" ;;
    lmf_qos*) echo "bw_share 1 default" ;;
    lmf_admit_class) echo "dt_sweep 1 default" ;;
    lmf_rst_sync) echo "reset_mid_traffic 1 default" ;;
    lmf_csr_rh) echo "rh_regs 1 default" ;;
    lmf_sched_hold) echo "rh_hold 1 default" ;;
    lmf_rh_*) echo "rh_rows 1 default" ;;
    lmf_axi_wr | lmf_wbuf | lmf_hazard | lmf_admit* | lmf_subch | lmf_top | lmf_sched*) echo "wr_random 1 default" ;;
    *) echo "rd_random 1 default" ;;
  esac
}

# Apply one operator to the first match on a line
apply_operator() {
  local text=$1 pattern=$2 replacement=$3
  printf '%s\n' "$text" | sed -E "s"$'\x01'"$pattern"$'\x01'"$replacement"$'\x01'
}

# Draw count lines of one class and append their rows
draw_class() {
  local seed=$1 class=$2 count=$3 candidates=$4
  local next_id file line text test
  [ "$count" -gt 0 ] || return 0

  next_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")

  awk -F'\t' -v class="$class" '$3 == class' "$candidates" |
    shuf -n "$count" --random-source=<(random_stream "$seed:$class") |
    while IFS=$'\t' read -r file line _ text; do
      # Choose among the operators that change this line
      local chosen name pattern replacement new_text
      chosen=$(awk -F'\t' '!/^#/ && NF == 3' "$operators" | while IFS=$'\t' read -r name pattern replacement; do
        if printf '%s\n' "$text" | grep -qE -- "$pattern"; then
          printf '%s\t%s\t%s\n' "$name" "$pattern" "$replacement"
        fi
      done | shuf -n 1 --random-source=<(random_stream "$seed:$file:$line"))
      IFS=$'\t' read -r name pattern replacement <<<"$chosen"
      new_text=$(apply_operator "$text" "$pattern" "$replacement")

      test=$(unit_test "$file")
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\t\n' \
        "$next_id" "$seed" "$file" "$line" "$class" "$name" "$text" "$new_text" "$test" >>"$table"
      echo "draw: M$(printf '%02d' "$next_id") $class $file:$line $name"
      next_id=$((next_id + 1))
    done
}

# Write the table header
write_header() {
  cat >"$table" <<'EOF'
# Deliberate test bugs: each row is a one-line fault planted in a scratch copy of the RTL to measure the tests, and is never part of the product.
id	draw	file	line	class	operator	old	new	test	result	waiver
EOF
}

# Count the rows of a class that still judge the tests
live_rows() {
  awk -F'\t' -v class="$1" '$1 ~ /^M[0-9]+$/ && $5 == class && $10 != "gone" && $10 != "no-build"' "$table" | wc -l
}

mode=${1:-}
case "$mode" in
  list)
    list_candidates
    ;;

  new | add)
    seed=${2:-}
    [ -n "$seed" ] || usage
    if [ "$mode" = new ]; then
      [ ! -e "$table" ] || { echo "draw: $table exists, use add" >&2; exit 1; }
      write_header
    fi
    candidates=$(mktemp)
    trap 'rm -f "$candidates"' EXIT

    list_candidates | untaken >"$candidates"
    count_candidates "$candidates" "$seed"

    for class in control data; do
      draw_class "$seed" "$class" $((per_class - $(live_rows "$class"))) "$candidates"
    done
    ;;

  since)
    revision=${2:-}
    seed=${3:-}
    [ -n "$revision" ] && [ -n "$seed" ] || usage
    git -C "$root" rev-parse --verify --quiet "$revision^{commit}" >/dev/null ||
      { echo "draw: unknown revision $revision" >&2; exit 1; }
    [ -e "$table" ] || { echo "draw: $table does not exist, use new" >&2; exit 1; }
    candidates=$(mktemp)
    changed=$(mktemp)
    trap 'rm -f "$candidates" "$changed"' EXIT

    # Keep the candidates on lines the change added
    changed_lines "$revision" >"$changed"
    list_candidates |
      awk -F'\t' 'NR == FNR { changed[$1 "\t" $2] = 1; next } ($1 "\t" $2) in changed' "$changed" - |
      untaken >"$candidates"
    echo "draw: $(wc -l <"$changed") lines added or changed in rtl/ since $revision"
    count_candidates "$candidates" "$seed"

    for class in control data; do
      draw_class "$seed" "$class" "$per_change" "$candidates"
    done
    ;;

  prune)
    awk -F'\t' '!($1 ~ /^M[0-9]+$/ && ($10 == "gone" || $10 == "no-build"))' "$table" >"$table.new"
    mv "$table.new" "$table"
    echo "draw: $(awk -F'\t' '$1 ~ /^M[0-9]+$/' "$table" | wc -l) rows left"
    ;;

  *)
    usage
    ;;
esac
