// Register offsets and request groups used by the tests
localparam logic [APB_ADDR_W-1:0] REG_QUOTA_MIN = 12'h000;
localparam logic [APB_ADDR_W-1:0] REG_QUOTA_MAX = 12'h040;
localparam logic [APB_ADDR_W-1:0] REG_CLASS_WEIGHT = 12'h080;
localparam logic [APB_ADDR_W-1:0] REG_CLASS_AGE_LIMIT = 12'h084;
localparam logic [APB_ADDR_W-1:0] REG_MEM_SLOTS = 12'h088;
localparam logic [APB_ADDR_W-1:0] REG_BUCKET_MIN_RATE = 12'h100;
localparam logic [APB_ADDR_W-1:0] REG_BUCKET_MAX_RATE = 12'h140;
localparam logic [APB_ADDR_W-1:0] REG_BUCKET_DEPTH = 12'h180;
localparam logic [APB_ADDR_W-1:0] REG_RETRY_COUNT = 12'h200;
localparam logic [APB_ADDR_W-1:0] REG_GRANT_COUNT = 12'h210;
localparam logic [APB_ADDR_W-1:0] REG_SF_UNCORRECTABLE = 12'h224;
localparam logic [APB_ADDR_W-1:0] REG_COUNT_CLEAR = 12'h228;
localparam logic [APB_ADDR_W-1:0] REG_EXCL_PASS_COUNT = 12'h240;
localparam logic [APB_ADDR_W-1:0] REG_EXCL_FAIL_COUNT = 12'h244;
localparam logic [APB_ADDR_W-1:0] REG_ATOMIC_COUNT = 12'h248;
localparam logic [APB_ADDR_W-1:0] REG_SF_STATUS = 12'h300;
localparam logic [APB_ADDR_W-1:0] REG_SF_POISON_CLEAR = 12'h308;
localparam logic [APB_ADDR_W-1:0] REG_SF_POISON = 12'h310;
localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h400;
localparam logic [APB_ADDR_W-1:0] REG_ERR_CLEAR = 12'h408;
localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_INFO = 12'h40c;
localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_ADDR_LO = 12'h410;
localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_ADDR_HI = 12'h414;
localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_TXN = 12'h418;

localparam int READ_OPS = 6;
localparam req_op_e READ_OP[READ_OPS] = '{REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_READ_CLEAN,
                                             REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED, REQ_READ_UNIQUE};
