# The macro columns fill the left and right core edges, so the pins go on the top and bottom edges.
# Placing them here also lets the flow skip its first global placement, which only serves to place pins.
place_pins -hor_layers M4 -ver_layers M5 -exclude left:* -exclude right:*
