# reduced builds for make pnr: a unit named MODULE.SIZE is synthesized and laid
# out with the top parameters given here

# two of the eleven released-word copies, 76 of 418 positions
UNIT_PARAMETERS.bcp_tower_map.pos76 := NUM_POS=76
