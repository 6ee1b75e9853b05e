# Libraries, cell rules and the checker's RTL job, sourced by the synthesis and equivalence scripts
lib=$FLOW_HOME/platforms/asap7/lib/NLDM

# Slow corner with the register-file and RAM macros
macro_libs=(--lib "$lib/fakeregfile_128x64.lib" --lib "$lib/fakeregfile_32x46.lib" --lib "$lib/fakeram7_256x32.lib")
libs=()
for name in SIMPLE AO OA INVBUF; do
  libs+=(--lib "$(ls "$lib"/asap7sc7p5t_${name}_RVT_SS_nldm_*.lib.gz)")
done
libs+=(--lib "$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "${macro_libs[@]}")

cell_rules=(--same-polarity --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*')

# The libraries as a list of the job file
liberty_list() {
  local quoted=() index
  for ((index = 1; index < ${#libs[@]}; index += 2)); do
    quoted+=("'${libs[index]}'")
  done
  echo "[$(IFS=,; echo "${quoted[*]}" | sed 's/,/, /g')]"
}

# Values that the RTL leaves open (reads past an end, x) may take any value in
# the netlist. The pass line of the checker then names dont_care.
golden_x_of() {
  if grep -qE '^(x|undriven|full_case|parallel_case|z) ' "$1"; then
    echo dont_care
  else
    echo free
  fi
}

# Job of the reference in/ref.v against a netlist, both with the reference's boxes.
# One clock in every unit, and an asynchronous reset where the module has one (the
# views of fme hold data registers only).
# Usage: rtl_job FOLDER TOP NETLIST GOLDEN_X BUDGET_S RSS_GB MAX_SIZE THREADS
rtl_job() {
  local folder=$1 top=$2 netlist=$3 golden_x=$4 budget=$5 memory=$6 max_size=$7 threads=$8
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['$netlist', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: $(liberty_list)"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  if grep -qE "^\s*input\b[^;]*\brst_ni\b" "$folder/in/ref.v"; then
    echo "reset: {rst_ni: 0}"
    echo "reset_cycles: 2"
  fi
  echo "hints: ['in/st']"
  echo "budget_wall_s: $budget"
  echo "budget_rss_gb: $memory"
  echo "max_size: $max_size"
  echo "threads: $threads"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
}

# Reference of TOP from the RTL tree in SOURCE into FOLDER/in/ref.v, with the macros
# and the given box flags as boxes. Exits 4 when there is none or it was stopped.
# Usage: write_reference SCRIPT SOURCE FOLDER TOP FILELIST [BOX_FLAGS...]
write_reference() {
  local script=$1 source=$2 folder=$3 top=$4 filelist=$5
  shift 5
  (cd "$source" && gatesyn ref --top "$top" "${macro_libs[@]}" "$@" -D WME_ASAP7_MACROS \
    --findings "$folder/in/ref.findings" -o "$folder/in/ref.v" -f "$filelist") > "$folder/ref.log" 2>&1 || {
    echo "$script: no reference for $top, see $folder/ref.log" >&2
    exit 4
  }
  if grep -q '^stop' "$folder/in/ref.findings"; then
    echo "$script: the reference of $top was stopped, see $folder/in/ref.findings" >&2
    exit 4
  fi
}

verdict_of() {
  case $1 in
    0) echo "proved" ;;
    1) echo "failed: not equivalent" ;;
    2) echo "failed: no answer" ;;
    *) echo "failed: the checker could not run (exit $1)" ;;
  esac
}
