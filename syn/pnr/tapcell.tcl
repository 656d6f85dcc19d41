# Rows stop 10 um short of a macro in x. A narrower row beside a macro gets only a strap of reduced width
# from the channel repair, and every via from its rail to that strap fails, so its cells would have no
# supply.
#
# The macro placer can still put two macros closer than its halo (26.5 um apart on cel_mat), and the row
# pieces between them then fail the same way. Pieces under 40 um are removed, which is the width of a VSS
# and a VDD strap of TopMetal1 at the grid's own width and spacing.
cut_rows -halo_width_x 10.0 -halo_width_y 3.0 -row_min_width 40.0
