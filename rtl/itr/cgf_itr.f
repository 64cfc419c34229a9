rtl/itr/cgf_itr.v
rtl/itr/cgf_itr_state.v
rtl/itr/cgf_itr_flip.v
