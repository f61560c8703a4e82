# The platform has no tap or end cells and only cuts the rows at macros. Here the rows are cut
# back by the macro halo as well, so no cell lands in front of the macro pins, and rows shorter
# than 14 um left beside a macro are removed.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
cut_rows -halo_width_x $halo_x -halo_width_y $halo_y -row_min_width 14
