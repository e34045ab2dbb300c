[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top asw_axi_tag_queue_formal asw_axi_tag_queue.sv asw_axi_tag_queue_check.sv asw_axi_tag_queue_formal.sv
prep -top asw_axi_tag_queue_formal

[files]
../../rtl/axi/asw_axi_tag_queue.sv
asw_axi_tag_queue_check.sv
asw_axi_tag_queue_formal.sv
