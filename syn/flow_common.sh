# Shared steps of the synthesis and layout scripts

# Report a failed check and stop
fail() {
  echo "FAIL $flow_name $design: $*"
  [ -n "${result_file:-}" ] && echo "FAIL $flow_name $design: $*" >>"$result_file"
  exit 1
}

# Check the flow and its tools
check_tools() {
  [ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] ||
    fail "FLOW_HOME does not point at the OpenROAD flow"
  command -v yosys >/dev/null || fail "yosys not found"
  command -v openroad >/dev/null || fail "openroad not found"
}

# Pick the file list of a block
pick_filelist() {
  local block=$1
  if [ -n "${FILELIST:-}" ]; then
    echo "$FILELIST"
  elif [ "$block" = crn_dec_core ]; then
    echo rtl/core/core.f
  else
    echo rtl/crn_top.f
  fi
}

# Resolve a file list to absolute paths, one a line
resolve_sources() {
  local filelist=$1 sources=$2 line file
  case "$filelist" in
    /*) ;;
    *) filelist=$repo/$filelist ;;
  esac
  [ -f "$filelist" ] || fail "file list $filelist not found"
  : >"$sources"
  while IFS= read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=$(echo "$line" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
    [ -z "$line" ] && continue
    case "$line" in
      \#*) continue ;;
      -* | +*) fail "unsupported file list option: $line" ;;
      /*) file=$line ;;
      *) file=$repo/$line ;;
    esac
    [ -f "$file" ] || fail "source $file not found"
    echo "$file" >>"$sources"
  done <"$filelist"
  [ -s "$sources" ] || fail "file list $filelist is empty"
}

# Set up the flow command for one block
flow_command() {
  local work=$1 sources=$2
  shift 2
  flow=(make -f "$FLOW_HOME/Makefile"
    DESIGN_CONFIG="$repo/syn/config.mk"
    WORK_HOME="$work"
    DESIGN="$design"
    LANES="$lanes"
    CRN_SOURCES="$sources"
    CRN_TOP_PARAMS="$top_params"
    NUM_CORES="${FLOW_CORES:-$(nproc)}"
    "$@")
}

# Abc can stall on a long temporary path without a terminal type
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

# Whether a module takes the LANES parameter
takes_lanes() {
  local file
  file=$(grep -lE "^module $1\b" "$repo"/rtl/*/*.sv "$repo"/rtl/*.sv | head -1)
  [ -n "$file" ] && grep -qE "parameter +int +LANES\b" "$file"
}
