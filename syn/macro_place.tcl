# ============================================================================
# macro_place.tcl : block placement of the top layout
# ============================================================================

# The slices stand side by side with their pin edges facing each other
# across a 50 um channel, and alc_shared sits above the channel with its
# slice pins facing down into it. The blocks take M1 to M6 over their area
# and leave only M7, which runs vertically, so no top net can cross a block
# from side to side.

place_macro -macro_name {g_slice\[0\].u_slice} -location {4.104 15.12}    -orientation MY
place_macro -macro_name {g_slice\[1\].u_slice} -location {354.294 15.12}  -orientation R0
place_macro -macro_name {u_shared}             -location {244.134 355.32} -orientation R180
