UNITS += seq_table
seq_table_DUT := yr_seq_table
seq_table_C :=
seq_table_SEEDS := 1 2 3
