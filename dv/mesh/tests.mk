# Mesh tests with flit injectors and ejectors

# $(call mesh_sim,NAME,SEED,EXTRA)
mesh_sim = $(call gx_sim,$(1),dv/mesh/mesh_tb.f,gx_mesh_tb,$(2),+target=$(1) $(3))

MESH_TESTS := \
  mesh_small_s0 \
  mesh_small_s1 \
  mesh_small_s2 \
  mesh_large_s0 \
  mesh_large_s1 \
  mesh_large_s2 \
  mesh_small_hotspot \
  mesh_large_neighbour \
  mesh_zero_load_small \
  mesh_zero_load_large \
  mesh_saturation_large \
  mesh_saturation_bulk_large \
  mesh_small_anchor \
  mesh_large_anchor \
  mesh_small_anchor_toggle \
  mesh_small_reset

TESTS += $(MESH_TESTS)
.PHONY: $(addprefix test-,$(MESH_TESTS))

# Uniform random traffic with backpressure at each link depth
test-mesh_small_s0:
	$(call mesh_sim,mesh_small_s0,101,+define+GX_LINK_STAGES=0 +packets=400)
test-mesh_small_s1:
	$(call mesh_sim,mesh_small_s1,102,+define+GX_LINK_STAGES=1 +packets=400)
test-mesh_small_s2:
	$(call mesh_sim,mesh_small_s2,103,+define+GX_LINK_STAGES=2 +packets=400)
test-mesh_large_s0:
	$(call mesh_sim,mesh_large_s0,104,+define+GX_LARGE +define+GX_LINK_STAGES=0)
test-mesh_large_s1:
	$(call mesh_sim,mesh_large_s1,105,+define+GX_LARGE +define+GX_LINK_STAGES=1)
test-mesh_large_s2:
	$(call mesh_sim,mesh_large_s2,106,+define+GX_LARGE +define+GX_LINK_STAGES=2)

# Other patterns
test-mesh_small_hotspot:
	$(call mesh_sim,mesh_small_hotspot,107,+traffic=hotspot +packets=300)
test-mesh_large_neighbour:
	$(call mesh_sim,mesh_large_neighbour,108,+define+GX_LARGE +traffic=neighbour +load=500)

# Measurements
test-mesh_zero_load_small:
	$(call mesh_sim,mesh_zero_load_small,109,+traffic=zero_load +zero_load_vcs=4)
test-mesh_zero_load_large:
	$(call mesh_sim,mesh_zero_load_large,110,+define+GX_LARGE +traffic=zero_load)
test-mesh_saturation_large:
	$(call mesh_sim,mesh_saturation_large,111,+define+GX_LARGE +traffic=saturation)

# The same on the two bulk VCs only, which is all that bulk AXI traffic uses
test-mesh_saturation_bulk_large:
	$(call mesh_sim,mesh_saturation_bulk_large,116,+define+GX_LARGE +traffic=saturation +bulk_only=1)

# Anchoring enabled on every port
test-mesh_small_anchor:
	$(call mesh_sim,mesh_small_anchor,112,+anchor=1 +packets=400)
test-mesh_large_anchor:
	$(call mesh_sim,mesh_large_anchor,113,+define+GX_LARGE +anchor=1)

# Anchor enables switched per port every 256 cycles, one link stage
test-mesh_small_anchor_toggle:
	$(call mesh_sim,mesh_small_anchor_toggle,115,+define+GX_LINK_STAGES=1 +anchor=2 +load=500 +packets=400)

# Reset in mid-traffic with anchors held, then traffic again
test-mesh_small_reset:
	$(call mesh_sim,mesh_small_reset,114,+reset_in_traffic=1 +anchor=1 +load=500)
