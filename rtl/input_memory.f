rtl/mcf_input_memory.v
