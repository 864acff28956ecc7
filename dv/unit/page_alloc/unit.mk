UNITS += page_alloc
page_alloc_DUT := yr_page_alloc
page_alloc_C :=
page_alloc_SEEDS := 1 2 3
