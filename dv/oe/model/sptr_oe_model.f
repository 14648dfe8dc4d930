dv/oe/model/sptr_oe_proto.c
dv/oe/model/sptr_oe_venue.c
dv/oe/model/sptr_oe_model.c
