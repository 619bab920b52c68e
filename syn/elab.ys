read_slang -D SYNTHESIS -f rtl/hwk_top.f syn/fakeram_blackbox.sv --top hwk_top
hierarchy -check -top hwk_top
proc
flatten
check -assert
check -nolatches -assert
