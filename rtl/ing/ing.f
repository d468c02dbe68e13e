rtl/ing/tkn_ing_pop.v
rtl/ing/tkn_ing_syn.v
rtl/ing/tkn_ing.v
