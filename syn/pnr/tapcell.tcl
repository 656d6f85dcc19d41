# Rows stop 10 um short of a macro in x. A narrower row beside a macro gets only a strap of reduced width
# from the channel repair, and every via from its rail to that strap fails, so its cells would have no
# supply.
cut_rows -halo_width_x 10.0 -halo_width_y 3.0
