#!/bin/bash
# =============================================================================
# equiv_parts.sh : routed netlist proved through its kept modules
# =============================================================================
# equiv_parts.sh TOP FILE_LIST ROUTED SYNTHESIZED STAGES DIR PART...
# SYNTHESIZED is the netlist that the layout started from, with each PART kept
# as a module of its own. The libraries, the options of the reference, the
# golden_x rule and the budget of each proof come from EQUIV_LIBS,
# EQUIV_REF_FLAGS, GOLDEN_X and EQUIV_BUDGET_S in the environment.

set -u
top=$1
list=$2
routed=$3
synthesized=$4
stages=$5
dir=$6
shift 6
parts="$*"
failed=0

# -----------------------------------------------------------------------------
# Job file and run
# -----------------------------------------------------------------------------

# write_job FOLDER TOP KIND, where KIND is link (netlist against netlist,
# register by register) or rtl (netlist against the reference from reset)
write_job() {
  local folder=$1 name=$2 kind=$3
  {
    echo "input_paths:"
    if [ "$kind" = link ]; then
      echo "  - 'in/syn.v'"
      echo "  - 'in/net.v'"
    else
      echo "  - ['in/ref.v', 'in/ref.v.boxes']"
      echo "  - ['in/net.v', 'in/ref.v.boxes']"
    fi
    echo "verilog_design1_top: '$name'"
    echo "verilog_design2_top: '$name'"
    echo "liberty_files:"
    for lib in $EQUIV_LIBS; do echo "  - '$lib'"; done
    if [ "$kind" = link ]; then
      echo "mode: strict"
      echo "registers: paired"
    else
      echo "mode: replace"
      echo "golden_x: $GOLDEN_X"
      echo "coarse_cells: true"
    fi
    if grep -Eq '^ *input +i_clk *;' "$folder/in/net.v"; then echo "clock: ['i_clk']"; fi
    if [ "$kind" = rtl ] && grep -Eq '^ *input +i_rst_n *;' "$folder/in/net.v"; then
      echo "reset: {i_rst_n: 0}"
      echo "reset_cycles: 2"
    fi
    if [ "$kind" = rtl ]; then echo "hints: ['in/st']"; fi
    echo "budget_wall_s: $EQUIV_BUDGET_S"
  } > "$folder/job.yaml"
}

# prove FOLDER LABEL KIND: run the job and print one line; only exit 0 passes
prove() {
  local folder=$1 label=$2 kind=$3 start rc verdict findings
  start=$(date +%s)
  (cd "$(realpath "$folder")" && eqcheck --config job.yaml > eqcheck.log 2>&1)
  rc=$?
  verdict=$(sed -n 's/.*Verdict: \([A-Z_]*\).*/\1/p' "$folder/eqcheck.log" | head -1)
  if [ "$kind" = link ]; then
    findings="routed against synthesized, registers paired"
  else
    findings="$(grep -cE '^(x|z|undriven) ' "$folder/in/ref.findings") x findings, golden_x $GOLDEN_X"
  fi
  printf '%-22s %-16s exit %d  %5d s  %s\n' "$label" "${verdict:-no verdict}" $rc \
    $(($(date +%s) - start)) "$findings"
  [ $rc -eq 0 ] || failed=1
}

# reference FOLDER TOP [BOX...]: the reference of one module, stopped where
# its findings need review
reference() {
  local folder=$1 name=$2
  shift 2
  if ! gatesyn ref --top "$name" $EQUIV_REF_FLAGS $(printf -- '--blackbox %s ' "$@") \
      --boxes-by-parameters -o "$folder/in/ref.v" --findings "$folder/in/ref.findings" \
      -f "$list" > "$folder/ref.log" 2>&1; then
    echo "equiv: $name reference failed, see $folder/ref.log"
    return 1
  fi
  if grep -E '^(full_case|parallel_case|latch|stop) ' "$folder/in/ref.findings"; then
    echo "equiv: $name findings above need review"
    return 1
  fi
}

# -----------------------------------------------------------------------------
# Routed against synthesized
# -----------------------------------------------------------------------------

mkdir -p "$dir/link/in"
cp "$synthesized" "$dir/link/in/syn.v"
cp "$routed" "$dir/link/in/net.v"
write_job "$dir/link" "$top" link
prove "$dir/link" "$top (layout)" link

# -----------------------------------------------------------------------------
# Each kept module, then the top with them as boxes
# -----------------------------------------------------------------------------

for part in $parts; do
  folder=$dir/$part
  mkdir -p "$folder/in"
  cp -r "$stages" "$folder/in/st"
  awk -v name="$part" '$0 ~ "^module " name "\\(" { keep = 1 } keep { print } keep && /^endmodule/ { keep = 0 }' \
    "$synthesized" > "$folder/in/net.v"
  if [ ! -s "$folder/in/net.v" ]; then
    echo "equiv: no module $part in $synthesized"
    failed=1
  elif reference "$folder" "$part"; then
    write_job "$folder" "$part" rtl
    prove "$folder" "$part" rtl
  else
    failed=1
  fi
done

folder=$dir/shell
mkdir -p "$folder/in"
cp -r "$stages" "$folder/in/st"
awk -v names=" $parts " '/^module / { name = $2; sub(/\(.*/, "", name); drop = index(names, " " name " ") > 0 }
  !drop { print } drop && /^endmodule/ { drop = 0 }' "$synthesized" > "$folder/in/net.v"
# shellcheck disable=SC2086
if reference "$folder" "$top" $parts; then
  write_job "$folder" "$top" rtl
  prove "$folder" "$top (shell)" rtl
else
  failed=1
fi

exit $failed
