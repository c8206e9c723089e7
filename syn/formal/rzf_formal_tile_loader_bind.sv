bind rzf_tile_loader rzf_formal_tile_loader u_formal (.*);
