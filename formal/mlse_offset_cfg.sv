// The second block of the miter comes from the library of the mutated copy
config mlse_offset_cfg;
  design mlse_offset;
  instance mlse_offset.u_moved liblist moved work;
endconfig
