#!/usr/bin/env bash
# Mutant line draw

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
operators=dv/mutants/operators.txt
export LC_ALL=C

# Units: name, default test, control lines, datapath lines, files
unit_table() {
  cat <<'EOF'
tx_framer        tx_framer_reset                                      2 1 rtl/tx/plm_tx_framer.sv rtl/tx/plm_tx_fifo.sv rtl/tx/plm_tx_packer.sv
stair_encoder    stair_encoder_mixed                                  1 1 rtl/tx/plm_stair_encoder.sv
regfile          regfile_unit                                         1 1 rtl/top/plm_regfile.sv
bch_dec          bch_dec_vectors,bch_dec_sim                          1 4 rtl/rx/plm_bch_dec.sv rtl/rx/plm_bch_locator.sv rtl/rx/plm_bch_roots.sv rtl/rx/plm_bch_check.sv
rx_framer        rx_framer                                            3 2 rtl/rx/plm_rx_framer.sv rtl/rx/plm_rx_align.sv rtl/rx/plm_rx_hunt.sv rtl/rx/plm_rx_sched.sv
syndrome_engine  syndrome_engine_stimulus_dense,syndrome_engine_dense 1 0 rtl/rx/plm_syndrome_engine.sv
window_mem       window_mem_mixed                                     2 1 rtl/rx/plm_window_mem.sv rtl/rx/plm_wm_bank.sv rtl/rx/plm_wm_flip_queue.sv
wm_flip_queue    window_mem_mixed                                     1 0 rtl/rx/plm_wm_flip_queue.sv
rx_decode        rx_decode_stimulus_t4,rx_decode_t4                   1 0 rtl/rx/plm_sched.sv rtl/rx/plm_rx_decode.sv
syn_store        syn_store_mixed                                      1 1 rtl/rx/plm_syn_store.sv rtl/rx/plm_syn_bank.sv
corr_router      corr_router_stimulus_random,corr_router_random       0 2 rtl/rx/plm_corr_router.sv
rx_core          rx_core_ber_t4                                       2 2 rtl/rx/plm_rx_core.sv rtl/rx/plm_rx_ctrl.sv rtl/rx/plm_deframer.sv rtl/rx/plm_dfr_overhead.sv rtl/rx/plm_dfr_pack.sv
EOF
}

usage() {
  echo "usage: $0 [--show | --lines] UNIT..." >&2
  echo "units: $(unit_table | awk '{ printf "%s ", $1 }')" >&2
  exit 2
}

# Produce a fixed random byte stream for shuf
random_stream() {
  openssl enc -aes-256-ctr -pass pass:"palmira-mutants:$1" -nosalt </dev/zero 2>/dev/null
}

# Print the lines that carry logic as "line<TAB>text"
logic_lines() {
  awk '
    function count(text, char,   total, position) {
      total = 0
      for (position = 1; position <= length(text); position++) {
        if (substr(text, position, 1) == char) total++
      }
      return total
    }

    BEGIN {
      keywords = "^(assign|return|else|if|end|begin|case|casez|unique|unique0|priority|for|foreach|while|repeat|do|default|always|always_ff|always_comb|always_latch|initial|final)$"
      declaration = "^[ \t]*(localparam|parameter|typedef|logic|wire|reg|bit|byte|int|integer|genvar|input|output|inout|import|module|package|function|task|struct|enum|var|string|real)[^A-Za-z0-9_]"
      typed = "^[ \t]*[A-Za-z_][A-Za-z0-9_]*(::[A-Za-z_][A-Za-z0-9_]*)?[ \t]*(\\[[^]]*\\][ \t]*)*[ \t][A-Za-z_][A-Za-z0-9_]*[ \t]*(\\[[^]]*\\][ \t]*)*[;,=]"
      instance = "^[ \t]*[A-Za-z_][A-Za-z0-9_]*[ \t]+(#[ \t]*\\(|[A-Za-z_][A-Za-z0-9_]*[ \t]*\\()"
      structure = "^[ \t]*(always_ff|always_comb|always_latch|always|initial|final|generate|endgenerate|endmodule|endfunction|endtask|endcase|endpackage|for|foreach|while|repeat)([^A-Za-z0-9_]|$)"
      bare = "^[ \t]*((end|begin|else|default)[ \t]*)+(:[ \t]*(begin)?[A-Za-z0-9_ \t]*)?;?[ \t]*$"
      depth = 0
      skip = ""
      reset = 0
      comment = 0
    }

    {
      # Drop comments, block comments included
      code = $0
      if (comment) {
        if (code !~ /\*\//) next
        sub(/^.*\*\//, "", code)
        comment = 0
      }
      gsub(/\/\*([^*]|\*+[^*\/])*\*+\//, "", code)
      if (code ~ /\/\*/) {
        sub(/\/\*.*$/, "", code)
        comment = 1
      }
      sub(/\/\/.*$/, "", code)
      if (code ~ /^[ \t]*$/) next

      # Leave out simulation-only and synthesis-only regions
      if (code ~ /^[ \t]*`(ifdef|ifndef)[ \t]/) {
        depth++
        synthesis[depth] = (code ~ /SYNTHESIS/)
        next
      }
      if (code ~ /^[ \t]*`(else|elsif)/) next
      if (code ~ /^[ \t]*`endif/) {
        depth--
        next
      }
      for (level = 1; level <= depth; level++) if (synthesis[level]) next

      # Finish a statement left out on an earlier line
      if (skip != "") {
        parens += count(code, "(") - count(code, ")")
        if (parens <= 0 && (skip == "macro" || code ~ /;/)) skip = ""
        next
      }

      # Leave out macros, assertions included
      parens = count(code, "(") - count(code, ")")
      if (code ~ /^[ \t]*`/) {
        if (parens > 0) skip = "macro"
        next
      }

      # Leave out the reset branch, up to the end that closes it
      if (reset > 0) {
        words = code
        gsub(/[^A-Za-z0-9_]+/, " ", words)
        total = split(words, word, " ")
        for (index_ = 1; index_ <= total && reset > 0; index_++) {
          if (word[index_] == "begin") reset++
          if (word[index_] == "end") reset--
        }
        if (reset > 0) next
      }
      if (code ~ /rst_ni/) {
        if (code ~ /if[ \t]*\([ \t]*![ \t]*rst_ni[ \t]*\)[ \t]*begin/) reset = 1
        next
      }

      # Leave out declarations, instances and lint sinks
      first = code
      sub(/^[ \t]*/, "", first)
      sub(/[^A-Za-z0-9_].*$/, "", first)
      if (code ~ declaration || (code ~ typed && first !~ keywords) ||
          (code ~ instance && first !~ keywords) || code ~ /unused/) {
        if (parens > 0 || code !~ /;/) skip = "statement"
        next
      }

      # Leave out structure and punctuation
      if (code ~ structure || code ~ bare) next
      if (code !~ /[A-Za-z0-9]/) next
      if (code ~ /^[ \t]*}/) next

      printf "%d\t%s\n", NR, $0
    }
  ' "$1"
}

# Print "line<TAB>operator<TAB>new text" for every operator that changes a logic line
mutations() {
  local file=$1 work=$2
  local constants name expr
  logic_lines "$file" >"$work/lines"
  cut -f2- "$work/lines" >"$work/old"
  constants=$(sed -nE 's/^\s*localparam[^=]*\<([A-Za-z_][A-Za-z0-9_]*)\s*=([^=].*)?$/\1/p' "$file" |
    paste -sd'|')
  : >"$work/mutations"
  while read -r name expr; do
    case "$name" in
      '' | '#'*) continue ;;
    esac
    if [[ "$expr" == *@CONST@* ]]; then
      [[ -n "$constants" ]] || continue
      expr=${expr//@CONST@/$constants}
    fi
    sed -E "$expr" "$work/old" >"$work/new"
    paste "$work/lines" "$work/new" |
      awk -F'\t' -v name="$name" '$2 != $3 { printf "%s\t%s\t%s\n", $1, name, $3 }' \
        >>"$work/mutations"
  done <"$operators"
  sort -t$'\t' -k1,1n -s "$work/mutations"
}

# Sort a logic line into control or datapath
line_class() {
  awk -F'\t' '
    BEGIN {
      control = "==|!=| < | > | >= |if \\(| [+-] 1|_on_|state|count|cnt|ptr|phase|valid|ready"
      control = control "|enable|_en[^a-z]|req|ack|busy|done|start|first|last|lock_|locked|load"
      control = control "|push|pop|pending|commit|armed|cadence|advance|slip|hunt|sel"
    }
    { print $1 "\t" ($2 ~ control ? "control" : "datapath") }
  '
}

# Draw one unit
draw_unit() {
  local unit=$1 test=$2 controls=$3 datapaths=$4
  shift 4
  local work file line class operator new old indent
  work=$(mktemp -d)
  : >"$work/candidates"

  # List every mutable line with its class
  for file in "$@"; do
    mkdir -p "$work/$file"
    mutations "$file" "$work/$file" >"$work/$file/all"
    cut -f1 "$work/$file/all" | uniq >"$work/$file/mutable"
    awk -F'\t' 'NR == FNR { keep[$1] = 1; next } ($1 in keep)' \
      "$work/$file/mutable" "$work/$file/lines" | line_class |
      awk -v file="$file" -F'\t' '{ printf "%s\t%s\t%s\n", file, $1, $2 }' >>"$work/candidates"
  done

  # Shuffle the lines and take the share of each class
  shuf --random-source=<(random_stream "$unit") "$work/candidates" |
    awk -F'\t' -v controls="$controls" -v datapaths="$datapaths" '
      $3 == "control" && taken["control"] < controls { taken["control"]++; print }
      $3 == "datapath" && taken["datapath"] < datapaths { taken["datapath"]++; print }
    ' | sort -t$'\t' -k1,1 -k2,2n >"$work/drawn"

  if [[ $(wc -l <"$work/drawn") -ne $((controls + datapaths)) ]]; then
    echo "draw: $unit has too few mutable lines" >&2
    rm -rf "$work"
    exit 1
  fi

  # Pick an operator for each drawn line
  while IFS=$'\t' read -r file line class; do
    operator=$(awk -F'\t' -v line="$line" '$1 == line { print $2 }' "$work/$file/all" |
      shuf -n 1 --random-source=<(random_stream "$unit:$file:$line"))
    new=$(awk -F'\t' -v line="$line" -v operator="$operator" \
      '$1 == line && $2 == operator { print $3 }' "$work/$file/all")
    old=$(sed -n "${line}p" "$file")
    indent=${old%%[![:space:]]*}
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$file" "$line" "${old#"$indent"}" \
      "${new#"$indent"}" "$operator" "$test" "$unit" "$class"
  done <"$work/drawn"
  rm -rf "$work"
}

# Parse the options
mode=append
case "${1:-}" in
  --show) mode=show; shift ;;
  --lines) mode=lines; shift ;;
  -h | --help | '') usage ;;
esac
[[ $# -gt 0 ]] || usage

# Check the tools
for tool in openssl shuf awk sed; do
  if ! command -v "$tool" >/dev/null; then
    echo "draw: $tool is needed" >&2
    exit 1
  fi
done

# Start the table if it does not exist yet
if [[ $mode == append && ! -f "$table" ]]; then
  {
    echo "# Deliberate test bugs, planted only in copies of the RTL under build/mutants/ and never in the product"
    printf 'id\tfile\tline\told\tnew\toperator\ttest\tunit\tclass\n'
  } >"$table"
fi

for unit in "$@"; do
  entry=$(unit_table | awk -v unit="$unit" '$1 == unit')
  if [[ -z "$entry" ]]; then
    echo "draw: unknown unit $unit" >&2
    usage
  fi
  read -r _ test controls datapaths files <<<"$entry"
  read -ra file_list <<<"$files"

  # List the eligible lines only
  if [[ $mode == lines ]]; then
    for file in "${file_list[@]}"; do
      logic_lines "$file" | line_class | awk -v file="$file" '{ print file "\t" $0 }'
    done
    continue
  fi

  # Show the draw without touching the table
  if [[ $mode == show ]]; then
    draw_unit "$unit" "$test" "$controls" "$datapaths" "${file_list[@]}"
    continue
  fi

  # Append a new unit, never redraw one already in the table
  if awk -F'\t' -v unit="$unit" '$8 == unit { found = 1 } END { exit !found }' "$table"; then
    echo "draw: $unit already has rows in $table, left unchanged" >&2
    exit 1
  fi
  last=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ && substr($1, 2) + 0 > last { last = substr($1, 2) + 0 }
    END { print last + 0 }' "$table")
  echo "draw: $unit, $controls control and $datapaths datapath lines"
  draw_unit "$unit" "$test" "$controls" "$datapaths" "${file_list[@]}" |
    awk -v last="$last" '{ printf "m%03d\t%s\n", last + NR, $0 }' >>"$table"
done
