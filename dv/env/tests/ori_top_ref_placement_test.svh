// ori_top_ref_placement_test: the test placement of *TPNoC: An Efficient Topology
// Reconfigurable NoC Generator*, section 4.1, on the edge fabric: the managers at routers 0
// and 1 write random bursts to the subordinates at routers 15 and 8, then read every burst
// back with the same address, length, size and type; the scoreboard checks each read byte
// against what was written. Every transaction is logged with its cycles (PKT lines: address
// handshake to last response, endpoint cycles).
class ori_top_ref_placement_test extends ori_top_base_test;

  int unsigned bursts_per_pair = 12;

  function new(ori_top_cfg cfg);
    super.new("top_ref_placement", cfg);
  endfunction

  virtual function void configure();
    cfg.log_txn = 1'b1;
  endfunction

  virtual task body();
    int unsigned mis[2];
    int unsigned sis[2];
    ori_axi_item wr [$];
    ori_axi_item rd;
    mis = '{cfg.mi_of_router(0), cfg.mi_of_router(1)};
    sis = '{cfg.si_of_router(15), cfg.si_of_router(8)};
    if (cfg.mi_of_router(
            0
        ) < 0 || cfg.mi_of_router(
            1
        ) < 0 || cfg.si_of_router(
            15
        ) < 0 || cfg.si_of_router(
            8
        ) < 0) begin
      fail("the fabric has no MI at routers 0 and 1 or no SI at routers 15 and 8");
      return;
    end
    foreach (mis[i]) begin
      foreach (sis[j]) begin
        for (int unsigned n = 0; n < bursts_per_pair; n++) begin
          wr.push_back(burst_to(mis[i], sis[j], n % 4, 1'b1));
          env.send(mis[i], wr[$]);
        end
      end
    end
    drain(200000);
    foreach (wr[k]) begin
      rd          = new();
      rd.is_write = 1'b0;
      rd.id       = wr[k].id;
      rd.addr     = wr[k].addr;
      rd.len      = wr[k].len;
      rd.size     = wr[k].size;
      rd.burst    = wr[k].burst;
      env.send(k / (2 * bursts_per_pair) == 0 ? mis[0] : mis[1], rd);
    end
    drain(200000);
    if (env.sb.n_bytes_checked == 0) fail("no read byte was checked");
  endtask

endclass
