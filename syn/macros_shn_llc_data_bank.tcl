# ============================================================================
# macros_shn_llc_data_bank.tcl : data bank macro placement
# ============================================================================

# The four macros of the data RAM sit in one row across the middle of the
# die, turned so that every clock pin lies on the lower edge of the row. The
# macro placer had put the narrow macros at the bottom edge, 174 um from the
# wide ones, and the clock tree reached them through long unbuffered wires
# that left the macro clock pins 63 ps apart after clock tree synthesis.
place_macro -macro_name {u_ram.g_macro.u_tiler/g_tile\[0\].g_wide\[0\].u_macro} \
  -location {3.026 93.552} -orientation R180
place_macro -macro_name {u_ram.g_macro.u_tiler/g_tile\[1\].g_wide\[0\].u_macro} \
  -location {40.276 93.552} -orientation R180
place_macro -macro_name {u_ram.g_macro.u_tiler/g_tile\[0\].g_narrow\[0\].u_macro} \
  -location {77.526 93.552} -orientation R180
place_macro -macro_name {u_ram.g_macro.u_tiler/g_tile\[1\].g_narrow\[0\].u_macro} \
  -location {89.886 93.552} -orientation R180
