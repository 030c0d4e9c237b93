#!/bin/sh
# RTL stamp of a unit netlist

set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)

# List the md5 of every source and include file
# Comments and blank space are dropped before hashing, so that an edited
# comment does not refuse a netlist that took an hour to build.
sources() {
  cd "$root"
  files=$(grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*//' -e '^+' rtl/plm_fec.f)
  includes=$(sed -n 's/^+incdir+//p' rtl/plm_fec.f | while read -r dir; do
    find "$dir" -maxdepth 1 -type f \( -name '*.svh' -o -name '*.vh' \) | sort
  done)
  python3 - $files $includes <<'PYTHON'
import hashlib
import re
import sys

token = re.compile(r'("(?:\\.|[^"\\\n])*")|//[^\n]*|/\*.*?\*/', re.S)
for name in sys.argv[1:]:
    with open(name, encoding="utf-8") as source:
        text = token.sub(lambda match: match.group(1) or " ", source.read())
    lines = (" ".join(line.split()) for line in text.splitlines())
    text = "\n".join(line for line in lines if line)
    print(f"{hashlib.md5(text.encode()).hexdigest()}  {name}")
PYTHON
}

# List the modules of an elaborated design by their definition names
# The flow logs too briefly to name them, so they are read from the design
# that the frontend wrote before mapping.
design_modules() {
  test -f "$1" || { echo "stamp: no design $1" >&2; exit 1; }
  sed -n 's/^module \\\([^$ ]*\).*/\1/p' "$1"
}

# List the modules of one unit, with those of its parts for an assembled unit
modules() {
  work=$1 unit=$2 variant=$3
  shift 3
  if [ $# -eq 0 ]; then
    list=$(design_modules "$work/results/asap7/$unit/$variant/1_1_yosys_canonicalize.rtlil")
  else
    list=$(design_modules "$work/results/asap7/$unit/glue/1_1_yosys_canonicalize.rtlil")
    for part in "$@"; do
      list="$list
$(cat "$work/results/asap7/$part/base/1_2_yosys.modules")"
    done
  fi
  test -n "$(echo $list)" || { echo "stamp: found no module of $unit" >&2; exit 1; }
  printf '%s\n' "$list" | sed '/^$/d' | sort -u
}

# Refuse a part whose own sources changed since its netlist was built
# A package or include file reaches every module, so any change to one refuses
# the part. So does a file that is gone, because its modules are unknown.
check() {
  work=$1 part=$2 current=$3
  dir=$work/results/asap7/$part/base
  test -f "$dir/1_2_yosys.v" || { echo "glue: no netlist of $part, run it first"; exit 1; }
  test -s "$dir/1_2_yosys.md5" || { echo "glue: $part has no RTL stamp, run it again"; exit 1; }
  test -s "$dir/1_2_yosys.modules" || { echo "glue: $part has no module list, run it again"; exit 1; }
  test -s "$current" || { echo "glue: no stamp of the current RTL"; exit 1; }

  changed=$(diff "$dir/1_2_yosys.md5" "$current" | sed -n 's/^[<>] [0-9a-f]*  //p' | sort -u)
  stale=""
  for file in $changed; do
    if [ ! -f "$root/$file" ] || [ "${file%.sv}" = "$file" ] ||
       grep -q '^[[:space:]]*package[[:space:]]' "$root/$file"; then
      stale="$stale $file"
      continue
    fi
    for module in $(sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' "$root/$file"); do
      if grep -qx "$module" "$dir/1_2_yosys.modules"; then
        stale="$stale $file"
        break
      fi
    done
  done
  if [ -n "$stale" ]; then
    echo "glue: the netlist of $part was built from other versions of$stale, run it again"
    exit 1
  fi
  echo "glue: $part netlist matches its RTL ($(echo $changed | wc -w) other files changed)"
}

command=$1
shift
case $command in
  sources) sources ;;
  modules) modules "$@" ;;
  check) check "$@" ;;
  *) echo "stamp: unknown command $command" >&2; exit 1 ;;
esac
