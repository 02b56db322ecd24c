# Keeps every unit of the top level as its own module through synthesis, so
# that timing can report cells and area per unit. The flow sources this after
# it has read the design.
setattr -mod -set keep_hierarchy 1 $::env(DESIGN_NAME)/t:kgl_* %M
