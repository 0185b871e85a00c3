+incdir+rtl
rtl/wtn_popcount.v
rtl/wtn_first_set.v
rtl/wtn_prefix_care.v
rtl/wtn_prio_pick.v
rtl/wtn_prio_level.v
rtl/wtn_acl_mask.v
rtl/wtn_acl_range.v
rtl/wtn_acl_hash.v
rtl/wtn_acl_class.v
rtl/wtn_acl_match.v
rtl/wtn_acl_pack.v
rtl/wtn_acl_unpack.v
rtl/wtn_cmp_acl.v
rtl/wtn_acl_ovf_entry.v
rtl/wtn_acl_ovf.v
