# Rows stop 3 um short of a macro, outside the 2 um halo of its power grid, so that the last rail beside it
# still gets vias up to the straps.
cut_rows -halo_width_x 3.0 -halo_width_y 3.0
