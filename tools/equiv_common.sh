# =============================================================================
# equiv_common.sh
# eqcheck job file and planted-difference control
# =============================================================================
#
# Sourced by tools/equiv.sh and tools/pnr_equiv.sh. A job runs in its own
# folder with its inputs in in/ below it, because eqcheck refuses inputs in
# its working folder.

# write_job FOLDER NETLIST TOP BUDGET THREADS
# NETLIST is a path below FOLDER/in, the reference and stages are in in/equiv
# and the libraries in in/lib and in/macros. Registers are free, and an x of
# the text is no licence for the netlist.
write_job() {
  local folder=$1
  local netlist=$2
  local top=$3
  local budget=$4
  local threads=$5
  local libraries=""
  local library

  for library in "$folder"/in/lib/*.lib "$folder"/in/macros/*.lib; do
    [ -f "$library" ] || continue
    libraries="$libraries${libraries:+, }'in/${library#"$folder"/in/}'"
  done

  cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/equiv/reference.v', 'in/equiv/reference.v.boxes']
  - ['in/$netlist', 'in/equiv/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/equiv/stages']
budget_wall_s: $budget
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB
}

# run_job FOLDER BUDGET
# Prints the exit code of eqcheck, 124 when the wall-clock limit stopped it
run_job() {
  local status=0
  (cd "$1" && timeout $(($2 + 300)) eqcheck --config job.yaml > eqcheck.txt 2>&1) ||
    status=$?
  echo "$status"
}

# plant_difference NETLIST
# Routes the first output bit that a cell drives through an added inverter.
# The check must find this difference, or its proof says nothing.
plant_difference() {
  python3 - "$1" <<'PYTHON'
import re
import sys

path = sys.argv[1]
text = open(path).read()
outputs = []
for width, names in re.findall(r"^\s*output\s+(\[\d+:\d+\]\s+)?([^;]+);", text, re.M):
    for name in names.split(","):
        name = name.strip()
        if width:
            high, low = (int(v) for v in re.findall(r"\d+", width))
            outputs.extend(f"{name}[{i}]" for i in range(min(high, low), max(high, low) + 1))
        else:
            outputs.append(name)
for port in outputs:
    pin = re.compile(r"\.(Y|QN|CON|SN)\((\s*\\?" + re.escape(port) + r"\s*)\)")
    match = pin.search(text)
    if match:
        break
else:
    print(f"no output of {path} is driven by a cell", file=sys.stderr)
    sys.exit(1)
text = text[:match.start()] + f".{match.group(1)}(planted_net)" + text[match.end():]
first_wire = re.search(r"^\s*wire\s", text, re.M).start()
body_end = text.rindex("endmodule")
# The output keeps the spelling of its connection, a bit of a bus or a name
target = match.group(2).strip()
if target.startswith("\\"):
    target += " "
text = (text[:first_wire] + "  wire planted_net;\n" + text[first_wire:body_end]
        + f"  INVx1_ASAP7_75t_R planted_inverter (.A(planted_net), .Y({target}));\n"
        + text[body_end:])
open(path, "w").write(text)
print(f"planted an inverter on {port}")
PYTHON
}

# write_pair_job FOLDER GOLDEN CANDIDATE TOP BUDGET THREADS
# Two netlists of library cells below FOLDER/in, compared register by
# register (paired, strict): each register of the candidate must have the
# name of one in the golden, the same clock and an input cone of the same
# function, and every output and macro pin must match. Buffers, sizing,
# cloned gates and rebuilt cones of a layout pass, a changed register does
# not.
write_pair_job() {
  local folder=$1
  local golden=$2
  local candidate=$3
  local top=$4
  local budget=$5
  local threads=$6
  local libraries=""
  local library

  for library in "$folder"/in/lib/*.lib "$folder"/in/macros/*.lib; do
    [ -f "$library" ] || continue
    libraries="$libraries${libraries:+, }'in/${library#"$folder"/in/}'"
  done

  cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/$golden']
  - ['in/$candidate']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
registers: paired
clock: ['clk']
budget_wall_s: $budget
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB
}

# plant_register_difference NETLIST
# Routes the data input of the first flip-flop of the netlist through an
# added inverter, so that a register's next state changes deep inside the
# design. A register-by-register check must find it.
plant_register_difference() {
  python3 - "$1" <<'PYTHON'
import re
import sys

path = sys.argv[1]
text = open(path).read()
instance = re.compile(r"^\s*(DFF\w*ASAP7_75t_R)\s+(\\\S+\s|\w+)\s*\(", re.M)
for match in instance.finditer(text):
    end = text.index(");", match.end())
    pin = re.compile(r"\.D\((\s*[^()]*?\s*)\)")
    data = pin.search(text, match.end(), end)
    if data and data.group(1).strip():
        break
else:
    print(f"no flip-flop with a data input in {path}", file=sys.stderr)
    sys.exit(1)
source = data.group(1).strip()
if source.startswith("\\"):
    source += " "
text = text[:data.start()] + ".D(planted_net)" + text[data.end():]
first_wire = re.search(r"^\s*wire\s", text, re.M).start()
body_end = text.index("endmodule", first_wire)
text = (text[:first_wire] + "  wire planted_net;\n" + text[first_wire:body_end]
        + f"  INVx1_ASAP7_75t_R planted_inverter (.A({source}), .Y(planted_net));\n"
        + text[body_end:])
open(path, "w").write(text)
print(f"planted an inverter on the data input of {match.group(2).strip()}")
PYTHON
}

# prove FOLDER NETLIST TOP BUDGET THREADS [GOLDEN]
# Runs the job of FOLDER and, when it proves, the copy with the planted
# difference in FOLDER/control. Without GOLDEN the netlist is held against
# the reference of in/equiv, with an inverter planted on an output; with
# GOLDEN (a netlist below FOLDER/in) the two netlists are paired register by
# register, with an inverter planted before a register. Sets proof,
# proof_seconds, control, control_seconds and verdict (proved, failed or
# undecided, with a reason).
prove() {
  local folder=$1
  local netlist=$2
  local top=$3
  local budget=$4
  local threads=$5
  local golden=${6:-}
  local start
  local planted=0

  if [ -n "$golden" ]; then
    write_pair_job "$folder" "$golden" "$netlist" "$top" "$budget" "$threads"
  else
    write_job "$folder" "$netlist" "$top" "$budget" "$threads"
  fi
  start=$(date +%s)
  proof=$(run_job "$folder" "$budget")
  proof_seconds=$(($(date +%s) - start))
  control=none
  control_seconds=0

  if [ "$proof" = 0 ]; then
    rm -rf "$folder/control"
    mkdir -p "$folder/control"
    cp -r "$folder/in" "$folder/control/in"
    cp "$folder/job.yaml" "$folder/control/job.yaml"
    if [ -n "$golden" ]; then
      plant_register_difference "$folder/control/in/$netlist" > "$folder/control/planted.txt" &&
        planted=1
    else
      plant_difference "$folder/control/in/$netlist" > "$folder/control/planted.txt" && planted=1
    fi
    if [ "$planted" = 1 ]; then
      start=$(date +%s)
      control=$(run_job "$folder/control" "$budget")
      control_seconds=$(($(date +%s) - start))
    fi
  fi

  case $proof in
    0)
      if [ "$control" = 1 ]; then
        verdict=proved
      else
        verdict="failed (planted difference not found, eqcheck exit $control)"
      fi
      ;;
    1) verdict="failed (not equivalent)" ;;
    2) verdict="undecided (no answer)" ;;
    124) verdict="undecided (time-out)" ;;
    *) verdict="failed (eqcheck exit $proof)" ;;
  esac
  if [ "$proof" != 0 ]; then
    grep -h 'Verdict' "$folder/eqcheck.log" "$folder/eqcheck.txt" 2>/dev/null | tail -n 1 >&2
  fi
}
