TESTS += plant_identity
plant_identity_TOP := tb_plant
plant_identity_SEED := 1
plant_identity_ARGS := -f dv/model/model.f dv/plant/tb_plant.sv dv/plant/jrb_plant.c
