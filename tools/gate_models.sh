# Sourced by the gate-level scripts.
# gate_models NETLIST ROOT prints the file-list lines of the cell models and
# the RAM macro models that NETLIST needs, and fails when a macro has no model.

gate_models() {
  local netlist=$1
  local root=$2
  local stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell
  local models=${TMPDIR:-/tmp}/wh_asap7_cell_models
  local path name macro
  local macro_files=()

  # CELL MODELS
  # The platform models only the RVT cells. The LVT cells behave alike, so a
  # renamed copy of the RVT models is made outside the repository at run time.
  mkdir -p "$models"
  for path in "$stdcell"/*RVT*.v "$stdcell/empty.v"; do
    echo "-v $path"
  done
  for path in "$stdcell"/*RVT*.v; do
    name=$(basename "$path" | sed 's/RVT/LVT/')
    # Cells only: the primitives are shared with the RVT files.
    awk '/^primitive/ { skip = 1 } !skip { print } /^endprimitive/ { skip = 0 }' "$path" |
      sed 's/_ASAP7_75t_R\b/_ASAP7_75t_L/g' > "$models/$name"
    echo "-v $models/$name"
  done
  sed 's/_ASAP7_75t_R\b/_ASAP7_75t_L/g' "$stdcell/empty.v" > "$models/empty_lvt.v"
  echo "-v $models/empty_lvt.v"

  # RAM MACROS
  # A netlist with macros takes the project's own models of them from syn/ram.
  for macro in $(grep -oE '^\s*fake(ram|regfile)[0-9a-z_]+' "$netlist" | tr -d ' ' | sort -u); do
    if [ ! -f "$root/syn/ram/$macro.sv" ]; then
      echo "gate_models: no model of the macro $macro in syn/ram" >&2
      return 5
    fi
    macro_files+=("$root/syn/ram/$macro.sv")
  done
  if [ ${#macro_files[@]} -gt 0 ]; then
    echo "$root/syn/ram/wh_sram_1rw_model.sv"
    echo "$root/syn/ram/wh_sram_1r1w_model.sv"
    printf '%s\n' "${macro_files[@]}"
  fi
}
