# =============================================================================
# macro_place.tcl : fixed places of the RAM macros
# =============================================================================

# counter register files, left edge
place_macro -macro_name {u_disturb_0.u_counts.g_macro_pair.u_macro} -location {2.187 71.304} -orientation R180
place_macro -macro_name {u_disturb_1.u_counts.g_macro_pair.u_macro} -location {2.187 157.68} -orientation MY

# golden line RAM, even and odd lines, bottom edge
place_macro -macro_name {u_margin_bist.u_golden_ram_even.g_macro.u_macro} -location {174.737 2.328} -orientation MX
place_macro -macro_name {u_margin_bist.u_golden_ram_odd.g_macro.u_macro} -location {155.632 2.328} -orientation MX
