# acl placement model on the project's group layouts, outside ci
ACL_PLACE_SRC := dv/acl/acl_table.cpp dv/acl/acl_place.cpp

$(BUILD)/acl/acl_place: $(ACL_PLACE_SRC) dv/acl/acl_place.h
	mkdir -p $(BUILD)/acl
	g++ -O2 -std=c++17 -Wall -Wextra -Werror $(ACL_PLACE_SRC) -o $@

.PHONY: acl-placement
acl-placement: $(BUILD)/acl/acl_place
	$(BUILD)/acl/acl_place
