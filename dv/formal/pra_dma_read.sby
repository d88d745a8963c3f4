[tasks]
properties
stages
table
issue
pair
order
slot0
slot1
slot2
slot3
slot4
slot5
slot6
slot7
entry0
entry1
entry2
entry3
entry4
entry5
entry6
entry7

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS pra_pkg.sv pra_dma_pkg.sv pra_ram_1r1w.sv pra_fifo.sv pra_dma_read.sv pra_dma_pair.sv pra_dma_count.sv pra_dma_read_formal.sv --top pra_dma_read_formal
prep -top pra_dma_read_formal
properties: select -set checked t:$check c:inv_* c:gen_* %u %d
stages: select -set checked c:inv_stages
table: select -set checked c:inv_table
issue: select -set checked c:inv_issue
pair: select -set checked c:inv_pair
order: select -set checked c:inv_order
slot0: select -set checked c:gen_slot?0?.inv_job_beats
slot1: select -set checked c:gen_slot?1?.inv_job_beats
slot2: select -set checked c:gen_slot?2?.inv_job_beats
slot3: select -set checked c:gen_slot?3?.inv_job_beats
slot4: select -set checked c:gen_slot?4?.inv_job_beats
slot5: select -set checked c:gen_slot?5?.inv_job_beats
slot6: select -set checked c:gen_slot?6?.inv_job_beats
slot7: select -set checked c:gen_slot?7?.inv_job_beats
entry0: select -set checked c:gen_entry?0?.inv_buffer
entry1: select -set checked c:gen_entry?1?.inv_buffer
entry2: select -set checked c:gen_entry?2?.inv_buffer
entry3: select -set checked c:gen_entry?3?.inv_buffer
entry4: select -set checked c:gen_entry?4?.inv_buffer
entry5: select -set checked c:gen_entry?5?.inv_buffer
entry6: select -set checked c:gen_entry?6?.inv_buffer
entry7: select -set checked c:gen_entry?7?.inv_buffer
chformal -assert -delay 1 t:$check @checked %d
chformal -assert -assert2assume t:$check @checked %d

[files]
../../rtl/pra_pkg.sv
../../rtl/pra_dma_pkg.sv
../../rtl/pra_ram_1r1w.sv
../../rtl/pra_fifo.sv
../../rtl/pra_dma_read.sv
../../rtl/pra_dma_pair.sv
../../rtl/pra_dma_count.sv
pra_dma_read_formal.sv
