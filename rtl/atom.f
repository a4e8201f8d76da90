+incdir+rtl/include
rtl/atom/grf_atom_alu.v
rtl/atom/grf_atom_seq.v
rtl/atom/grf_atom_dev.v
rtl/atom/grf_atom.v
