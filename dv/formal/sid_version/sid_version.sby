[options]
mode prove
depth 4
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL pna_ram_sp_free.sv pna_sid_lpm_alloc_free.sv pna_sid_lpm_lookup.sv pna_sid_lpm_mem.sv pna_sid_lpm_search.sv pna_sid_lpm_rebuild.sv pna_sid_lpm_mknode.sv pna_sid_lpm_walk.sv pna_sid_lpm_root.sv pna_sid_lpm_release.sv pna_sid_lpm_decide.sv pna_sid_lpm_bottom.sv pna_sid_lpm_gather.sv pna_sid_lpm_pathcopy.sv pna_sid_lpm_update.sv pna_sid_lpm_trie.sv pna_tblmgr_ver.sv pna_sid_version_formal.sv --top pna_sid_version_formal
prep -top pna_sid_version_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/sid_lpm/pna_sid_lpm_types.svh
../../../rtl/sid_lpm/pna_sid_lpm_lookup.sv
../../../rtl/sid_lpm/pna_sid_lpm_mem.sv
../../../rtl/sid_lpm/pna_sid_lpm_search.sv
../../../rtl/sid_lpm/pna_sid_lpm_rebuild.sv
../../../rtl/sid_lpm/pna_sid_lpm_mknode.sv
../../../rtl/sid_lpm/pna_sid_lpm_walk.sv
../../../rtl/sid_lpm/pna_sid_lpm_root.sv
../../../rtl/sid_lpm/pna_sid_lpm_release.sv
../../../rtl/sid_lpm/pna_sid_lpm_decide.sv
../../../rtl/sid_lpm/pna_sid_lpm_bottom.sv
../../../rtl/sid_lpm/pna_sid_lpm_gather.sv
../../../rtl/sid_lpm/pna_sid_lpm_pathcopy.sv
../../../rtl/sid_lpm/pna_sid_lpm_update.sv
../../../rtl/sid_lpm/pna_sid_lpm_trie.sv
../../../rtl/tblmgr/pna_tblmgr_ver.sv
pna_ram_sp_free.sv
pna_sid_lpm_alloc_free.sv
pna_sid_version_formal.sv
