# Shared by pnr_block.sh and eq_rtl.sh, which source it.

# block_libraries MACRO.. sets lib_files and lib_args (--lib FILE each) to the
# cell library and the named SRAM macros at the slow corner
block_libraries() {
  local libs=$PDK_ROOT/ihp-sg13g2/libs.ref
  local macro
  lib_files=("$libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib")
  for macro in "$@"; do
    lib_files+=("$libs/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib")
  done
  lib_args=()
  local lib
  for lib in "${lib_files[@]}"; do
    lib_args+=(--lib "$lib")
  done
}

# block_parameters NAME=VALUE,..|- sets parameter_args (-G NAME=VALUE each)
block_parameters() {
  local pairs pair
  parameter_args=()
  if [ "$1" != "-" ]; then
    IFS=, read -ra pairs <<< "$1"
    for pair in "${pairs[@]}"; do
      parameter_args+=(-G "$pair")
    done
  fi
}
