# Keeps every kgl_ submodule of the top as a module of its own through
# synthesis, so that timing can report cells and area per instance. The flow
# sources this after it has read the design.
setattr -mod -set keep_hierarchy 1 $::env(DESIGN_NAME)/t:kgl_* %M
