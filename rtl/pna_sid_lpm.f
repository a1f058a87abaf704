+incdir+rtl/sid_lpm
rtl/sid_lpm/pna_sid_lpm_lookup.sv
rtl/sid_lpm/pna_sid_lpm_mem.sv
rtl/sid_lpm/pna_sid_lpm_search.sv
rtl/sid_lpm/pna_sid_lpm_alloc.sv
rtl/sid_lpm/pna_sid_lpm_rebuild.sv
rtl/sid_lpm/pna_sid_lpm_mknode.sv
rtl/sid_lpm/pna_sid_lpm_walk.sv
rtl/sid_lpm/pna_sid_lpm_root.sv
rtl/sid_lpm/pna_sid_lpm_release.sv
rtl/sid_lpm/pna_sid_lpm_decide.sv
rtl/sid_lpm/pna_sid_lpm_bottom.sv
rtl/sid_lpm/pna_sid_lpm_gather.sv
rtl/sid_lpm/pna_sid_lpm_pathcopy.sv
rtl/sid_lpm/pna_sid_lpm_update.sv
rtl/sid_lpm/pna_sid_lpm_trie.sv
rtl/pna_sid_lpm.sv
