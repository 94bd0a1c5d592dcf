# =============================================================================
# macro_place.tcl : fixed places of the RAM macros
# =============================================================================

# counter register files, left edge
place_macro -macro_name {u_disturb_0.u_counts.g_macro_pair.u_macro} -location {2.187 71.304} -orientation R180
place_macro -macro_name {u_disturb_1.u_counts.g_macro_pair.u_macro} -location {2.187 157.68} -orientation MY

# golden line RAM halves, bottom edge
place_macro -macro_name {u_margin_bist.u_golden_ram.g_macro.g_half\[0\].u_macro} -location {174.737 2.328} -orientation MX
place_macro -macro_name {u_margin_bist.u_golden_ram.g_macro.g_half\[1\].u_macro} -location {155.632 2.328} -orientation MX
