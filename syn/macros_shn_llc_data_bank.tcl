# ============================================================================
# macros_shn_llc_data_bank.tcl : data bank macro placement
# ============================================================================

# The two tiles of the data RAM sit in one row along the top edge, each
# mirrored so that its clock pin faces its neighbours. The macro placer had
# put the narrow macros at the bottom edge, 174 um from the wide ones, and
# the unbuffered clock wires between them spread the macro clock pins by
# 63 ps after clock tree synthesis.
place_macro -macro_name {u_ram.g_macro.u_tiler/g_tile\[0\].g_wide\[0\].u_macro} \
  -location {40.276 93.552} -orientation MY
place_macro -macro_name {u_ram.g_macro.u_tiler/g_tile\[1\].g_wide\[0\].u_macro} \
  -location {3.026 93.552} -orientation MY
place_macro -macro_name {u_ram.g_macro.u_tiler/g_tile\[0\].g_narrow\[0\].u_macro} \
  -location {77.526 135.552} -orientation MY
place_macro -macro_name {u_ram.g_macro.u_tiler/g_tile\[1\].g_narrow\[0\].u_macro} \
  -location {89.886 135.552} -orientation MY
