#!/usr/bin/env bash
# Shared pieces of the unit scripts

# Print the file list of a unit
unit_flist() {
  case $1 in
    xt_specwr | xt_xmul) echo rtl/xmul/xmul.f ;;
    xt_codegen_gen | xt_codegen_jump) echo rtl/codegen/codegen.f ;;
    xt_frame_mux | xt_seq) echo rtl/seq/seq.f ;;
    xt_top) echo rtl/xt.f ;;
    xt_trk_*) echo rtl/trk/trk.f ;;
    *) echo "rtl/${1#xt_}/${1#xt_}.f" ;;
  esac
}

# Print the sources and +incdir+ words of a file list, nested lists expanded
flist_words() {
  local word rest
  while read -r word rest; do
    case $word in
      '' | '#'* | //*) ;;
      -f) flist_words "$rest" ;;
      *) echo "$word" ;;
    esac
  done <"$1"
}

# Sort the words of a file list into the arrays sources and incdirs
# A second argument is put before every path.
flist_split() {
  local prefix=${2:-} word
  sources=()
  incdirs=()
  while read -r word; do
    case $word in
      +incdir+*) incdirs+=("$prefix${word#+incdir+}") ;;
      *) sources+=("$prefix$word") ;;
    esac
  done < <(flist_words "$1")
}

# Print the slow-corner cell libraries (picoseconds), the macros (nanoseconds) last
slow_libs() {
  local dir=$1/platforms/asap7/lib/NLDM
  printf '%s\n' \
    "$dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" \
    "$dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz" \
    "$dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz" \
    "$dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz" \
    "$dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz" \
    "$dir/fakeram7_2048x39.lib" \
    "$dir/fakeram7_256x32.lib"
}

# Fail when a command of the SDC did not run in a synthesis log
# gatesyn only warns (SDC-002) on an SDC command that fails, which would
# leave the netlist built and timed under other constraints than the file's.
refuse_sdc_errors() {
  local log=$1 message=$2
  if grep -q 'SDC-002' "$log"; then
    grep 'SDC-002' "$log" | head -10 >&2
    echo "$message (SDC-002)" >&2
    exit 1
  fi
}
