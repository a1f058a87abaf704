[tasks]
slots4_batch2
slots6_batch3
slots3_batch1
queues4_slots256_batch128

[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
slots4_batch2: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL pna_pkg.sv pna_credit_pkg.sv pna_ram_1r1w.sv pna_credit_grant.sv pna_credit_grant_formal.sv --top pna_credit_grant_formal -G Slots=4 -G Batch=2
slots6_batch3: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL pna_pkg.sv pna_credit_pkg.sv pna_ram_1r1w.sv pna_credit_grant.sv pna_credit_grant_formal.sv --top pna_credit_grant_formal -G Slots=6 -G Batch=3
slots3_batch1: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL pna_pkg.sv pna_credit_pkg.sv pna_ram_1r1w.sv pna_credit_grant.sv pna_credit_grant_formal.sv --top pna_credit_grant_formal -G Slots=3 -G Batch=1
queues4_slots256_batch128: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL pna_pkg.sv pna_credit_pkg.sv pna_ram_1r1w.sv pna_credit_grant.sv pna_credit_grant_formal.sv --top pna_credit_grant_formal -G NumQueues=4 -G Slots=256 -G Batch=128
setundef -anyseq
prep -top pna_credit_grant_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/pna_pkg.sv
../../../rtl/common/pna_ram_1r1w.sv
../../../rtl/credit/pna_credit_pkg.sv
../../../rtl/credit/pna_credit_grant.sv
pna_credit_grant_formal.sv
