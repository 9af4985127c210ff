+incdir+rtl/include
+incdir+rtl/core
-f rtl/fetch/fetch.f
-f rtl/exec/exec.f
-f rtl/div/div.f
rtl/core/rdn_decode.v
rtl/core/rdn_regfile.v
rtl/core/rdn_branch.v
rtl/core/rdn_commit.v
rtl/core/rdn_issue_lock.v
rtl/core/rdn_issue_steer.v
rtl/core/rdn_issue_stages.v
rtl/core/rdn_issue_bundle.v
rtl/core/rdn_issue_exc.v
rtl/core/rdn_issue.v
rtl/core/rdn_core.v
